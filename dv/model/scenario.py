# Test scenario: memory image, test program and expected stream

import json
import os
import struct

import numpy as np

import sls_model as m

REG_ID = 0x000
REG_VERSION = 0x004
VERSION_MAJOR = 1
VERSION_MINOR = 2
REG_BUILD0 = 0x008
REG_BUILD1 = 0x00C
REG_IRQ = 0x010
REG_BUILD2 = 0x014

# Hot-row cache registers
CACHE_CTRL = 0x020
CACHE_CMD = 0x024
CMD_INVALIDATE, CMD_UNPIN, CMD_CLEAR = 0x1, 0x2, 0x4
PIN_BASE_LO, PIN_BASE_HI, PIN_LINES, PIN_CTRL = 0x0, 0x4, 0x8, 0xC
PIN_WINDOWS = 4

CTRL, STATUS, DESC_LO, DESC_HI, DESC_SIZE, DESC_TAIL, DESC_HEAD = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18
CPL_LO, CPL_HI, CPL_SIZE, CPL_HEAD, CPL_TAIL = 0x1C, 0x20, 0x24, 0x28, 0x2C
IRQ_STATUS, ERR_STATUS, ERR_BAG, ERR_POS = 0x30, 0x34, 0x38, 0x3C

BUILDS = {
    "default": dict(define="CfgDefault", ports=4, reducers=8, lanes=16, reads=256, jobs=4,
                    cache_lines=1024),
    "reduced": dict(define="CfgReduced", ports=1, reducers=2, lanes=8, reads=256, jobs=4,
                    cache_lines=256),
    "smallest": dict(define="CfgSmallest", ports=1, reducers=2, lanes=8, reads=32, jobs=2,
                     cache_lines=0),
    "largest": dict(define="CfgLargest", ports=4, reducers=16, lanes=32, reads=256, jobs=8,
                    cache_lines=4096),
    "two_ports": dict(define="CfgTwoPorts", ports=2, reducers=8, lanes=16, reads=256, jobs=4,
                      cache_lines=1024),
    "two_reducers": dict(define="CfgTwoReducers", ports=4, reducers=2, lanes=16, reads=256, jobs=4,
                         cache_lines=1024),
    "three_reducers": dict(define="CfgThreeReducers", ports=4, reducers=3, lanes=16, reads=256,
                           jobs=4, cache_lines=1024),
    "twelve_reducers": dict(define="CfgTwelveReducers", ports=4, reducers=12, lanes=16, reads=256,
                            jobs=4, cache_lines=1024),
    "sixteen_reducers": dict(define="CfgSixteenReducers", ports=4, reducers=16, lanes=8, reads=256,
                             jobs=4, cache_lines=1024),
    "reads64": dict(define="CfgReads64", ports=4, reducers=8, lanes=16, reads=64, jobs=4,
                    cache_lines=1024),
    "reads128": dict(define="CfgReads128", ports=4, reducers=8, lanes=16, reads=128, jobs=4,
                     cache_lines=1024),
    "train": dict(define="CfgTraining", ports=4, reducers=8, lanes=16, reads=256, jobs=4,
                  training=True, cache_lines=1024),
    "train_reduced": dict(define="CfgTrainingReduced", ports=1, reducers=2, lanes=8, reads=256,
                          jobs=4, training=True, cache_lines=256),
    "train_smallest": dict(define="CfgTrainingSmallest", ports=1, reducers=2, lanes=8, reads=32,
                           jobs=2, training=True, cache_lines=0),
    "train_largest": dict(define="CfgTrainingLargest", ports=4, reducers=16, lanes=32, reads=256,
                          jobs=8, training=True, cache_lines=4096),
}

POLL_LIMIT = 400000


def ring_reg(ring, offset):
    return 0x100 + 0x40 * ring + offset


def pin_reg(window, offset):
    return 0x040 + 0x10 * window + offset


def counter_reg(port, offset):
    return 0x080 + 0x10 * port + offset


class Ring:
    def __init__(self, index, desc_base, desc_size, cpl_base, cpl_size):
        self.index = index
        self.desc_base = desc_base
        self.desc_size = desc_size
        self.cpl_base = cpl_base
        self.cpl_size = cpl_size
        self.tail = 0
        self.cpl_tail = 0
        self.cpl_head = 0
        self.pending = []   # (job, result, desc_index) in completion order
        self.done = 0
        self.filled = set()   # slots whose descriptor the loaded image holds


class Scenario:
    def __init__(self, seed, build):
        self.seed = seed
        self.build = build
        self.cfg = BUILDS[build]
        self.rng = np.random.default_rng(seed)
        self.mem = m.Memory()
        self.alloc = m.Allocator()
        self.prog = []
        self.segments = [[]]
        self.rings = {}
        self.error_ranges = []
        self.metrics = {}
        self.max_cycles = 200000
        self.progress = 0
        self.notes = []
        self.row_beats = 0
        self.row_beats_exact = True
        self.abortable = {}

        # Training variant: expected writes, write error ranges and image checks
        self.training = bool(self.cfg.get("training"))
        self.image = m.Image()
        self.write_error_ranges = []
        self.job_writes = {}
        self.images = []

        # Lines that the testbench rewrites at run time, as another writer would
        self.rewrites = m.Memory()

    # Program primitives
    def cmd(self, *words):
        self.prog.append(" ".join(str(w) if isinstance(w, str) else f"{w:x}" for w in words))

    def write(self, addr, data):
        self.cmd("W", addr, data)

    def read(self, addr, data, mask=0xFFFFFFFF):
        self.cmd("R", addr, data, mask)

    def read_error(self, addr):
        self.cmd("RE", addr)

    def poll(self, addr, data, mask=0xFFFFFFFF, limit=POLL_LIMIT):
        self.cmd("P", addr, data, mask, limit)

    def delay(self, cycles):
        self.cmd("D", cycles)

    def memory_timing(self, lat_min=100, lat_max=600, ar_gap=20, r_gap=10, w_gap=20):
        self.cmd("MEM", lat_min, lat_max, ar_gap, r_gap, w_gap)

    def keyed_timing(self, on=True):
        """Restart the memories' random draws from the seed, so that each job started after this
        command meets the same draws, or return them to the simulator's random stream."""
        self.cmd("MEMKEY", int(on), self.seed)

    def read_at_ar(self, on=True):
        """Row reads take their data when the AR is accepted, so a read whose AR came before a
        write returns the old data however late its beats go out."""
        self.cmd("RDAR", int(on))

    def slow(self, lo, hi, extra):
        self.cmd("SLOW", lo, hi, extra)

    def tready(self, percent):
        self.cmd("TREADY", percent)

    def slverr(self, lo, hi):
        self.error_ranges.append((lo, hi))
        self.cmd("ERR", lo, hi)

    def write_timing(self, aw_gap=20, w_gap=20, b_min=100, b_max=600):
        self.cmd("WMEM", aw_gap, w_gap, b_min, b_max)

    def write_slow(self, lo, hi, extra):
        """Write bursts whose AWADDR lies in [lo, hi] get their response extra cycles later."""
        self.cmd("WSLOW", lo, hi, extra)

    def write_error(self, lo, hi, resp=2):
        """Write bursts that hold a line of [lo, hi] answer SLVERR (2) or DECERR (3)."""
        self.write_error_ranges.append((lo, hi))
        self.cmd("WERR", lo, hi, resp)

    # Expected memory image of the training variant
    def memory_now(self):
        """The memory as the next job will find it: the loaded image with expected writes applied."""
        if not self.training:
            if not self.rewrites.lines:
                return self.mem
            out = m.Memory()
            out.lines = {k: bytearray(v) for k, v in self.mem.lines.items()}
            out.lines.update({k: bytearray(v) for k, v in self.rewrites.lines.items()})
            return out
        return m.Image.overlay(self.mem, self.image.lines)

    def rewrite(self, addr, data):
        """Have the testbench replace whole lines of memory now, while no job reads them."""
        assert addr % m.LINE == 0 and len(data) % m.LINE == 0
        for k in range(0, len(data), m.LINE):
            line = addr + k
            self.cmd("MWL", line, int.from_bytes(data[k:k + m.LINE], "little"))
            if self.training:
                self.image.write(line, data[k:k + m.LINE])
            else:
                self.rewrites.lines[line] = bytearray(data[k:k + m.LINE])

    # Hot-row cache registers
    def cache_enable(self, on=True):
        self.write(CACHE_CTRL, int(on))

    def cache_command(self, bits):
        self.write(CACHE_CMD, bits)

    def pin_window(self, window, base, lines, enable=True):
        """Pin window over lines [base, base + 64 x lines) of byte addresses."""
        self.write(pin_reg(window, PIN_CTRL), 0)
        self.write(pin_reg(window, PIN_BASE_LO), base & 0xFFFFFFFF)
        self.write(pin_reg(window, PIN_BASE_HI), base >> 32)
        self.write(pin_reg(window, PIN_LINES), lines)
        self.write(pin_reg(window, PIN_CTRL), int(enable))

    def cache_mark(self):
        """Clear the counters and start the read log's count; every job must have completed."""
        self.cache_command(CMD_CLEAR)
        self.cmd("CMARK")

    def cache_check(self, name, beats, lookups=None):
        """Memory beats since the mark = beats - hits, and lines looked up if given. When every
        read was looked up, each port's memory beats = its lookups - its hits as well."""
        flags = int(lookups is not None) | int(lookups == beats and beats > 0) << 1
        self.cmd("CIDENT", name, beats, 0 if lookups is None else lookups, flags)

    def cache_window_reads(self, name, first, last, limit=0):
        """Memory reads of each line of [first, last] since the mark, at most limit."""
        self.cmd("CLINES", name, first & ~(m.LINE - 1), last & ~(m.LINE - 1), limit)

    def expect_write(self, addr, data):
        self.image.write(addr, data)

    def expect_either(self, addr, data):
        self.image.either(addr, data)

    def expect_free(self, addr, length):
        self.image.free(addr, length)

    def check_image(self):
        """Compare the whole memory with the expected image once every job so far has completed."""
        name = f"img_{len(self.images)}.txt"
        self.images.append((name, self.image.snapshot()))
        self.cmd("IMG", name)

    def reset(self, cycles=8):
        # Writes of jobs in flight may or may not have landed
        for r in self.rings.values():
            for k, (job, result, slot) in enumerate(r.pending):
                for addr, data in self.job_writes.get(id(job), []):
                    self.image.downgrade(addr, len(data))
                self.image.either(r.cpl_base + m.CPL_BYTES * ((r.cpl_tail + k) % r.cpl_size),
                                  record_of(result, slot))
        self.cmd("RST", cycles)
        self.row_beats_exact = False
        self.rings = {}
        self.segments.append([])
        self.cmd("SINK", len(self.segments) - 1)

    # Ring set-up and jobs
    def job(self, **kw):
        job = m.Job(self.rng, self.alloc, **kw)
        if self.training:
            self.place_output(job)
        return job

    def place_output(self, job):
        """Pooled rows packed one after another, unless the test gave a base and stride."""
        size = job.dim * m.out_elem_bytes(job.out_fmt)
        if job.out_stride is None:
            job.out_stride = size
        if job.out_base is None:
            span = job.out_stride * max(len(job.bags) - 1, 0) + size
            job.out_base = self.alloc.alloc(span + 64, 64)

    def setup_ring(self, ring, desc_size=16, cpl_size=8, irq=False):
        desc_base = self.alloc.alloc(m.DESC_BYTES * desc_size, 128)
        cpl_base = self.alloc.alloc(m.CPL_BYTES * cpl_size, 64)
        r = Ring(ring, desc_base, desc_size, cpl_base, cpl_size)
        self.rings[ring] = r
        self.write(ring_reg(ring, DESC_LO), desc_base & 0xFFFFFFFF)
        self.write(ring_reg(ring, DESC_HI), desc_base >> 32)
        self.write(ring_reg(ring, DESC_SIZE), desc_size)
        self.write(ring_reg(ring, CPL_LO), cpl_base & 0xFFFFFFFF)
        self.write(ring_reg(ring, CPL_HI), cpl_base >> 32)
        self.write(ring_reg(ring, CPL_SIZE), cpl_size)
        self.write(ring_reg(ring, CTRL), 0x1 | (0x4 if irq else 0))
        return r

    def submit(self, ring, jobs, doorbell=True):
        """Place jobs in the ring's next slots; their results join the expected stream."""
        r = self.rings[ring]
        seg = self.segments[-1]
        out = []
        for job in jobs:
            slot = r.tail
            # The image holds one descriptor per slot, so a ring must be large enough for its jobs
            if slot in r.filled:
                raise ValueError(f"ring {ring}: descriptor slot {slot} used twice in one image")
            r.filled.add(slot)
            self.mem.write(r.desc_base + m.DESC_BYTES * slot, job.descriptor())
            job.place(self.mem)
            if hasattr(job, "expect"):
                # Backward jobs give their own result and expected writes
                result = job.expect(self)
                self.row_beats_exact = False
            else:
                result = m.evaluate(job, self.memory_now(), self.error_ranges)
                result = bus_error_result(job, result, self.error_ranges)
                if result.status == m.ST_OK:
                    self.row_beats += m.row_beats(job)
                elif result.status != m.ST_DESC:
                    self.row_beats_exact = False
                if self.training:
                    result = self.expect_pooled_rows(job, result)
                    self.watch_rows(r, job)
                    if result.status == m.ST_WRITE_ERROR:
                        self.row_beats_exact = False
            seg.append(("J", ring))
            if not self.training:
                for beat in m.stream_beats(job, result, ring):
                    seg.append(("B", ring) + beat)
            r.pending.append((job, result, slot))
            r.tail = (r.tail + 1) % r.desc_size
            out.append(result)
        if doorbell:
            self.doorbell(ring)
        return out

    def expect_pooled_rows(self, job, result):
        """Expected pooled-row writes of a forward job, cut at the first failed write.

        Bags before the failed bag are written exactly. The failed bag and the bags after it may
        each be written or not, and the lines of an error range are never written."""
        writes = m.output_writes(job, result)
        failed = m.write_error_bag(job, result, self.write_error_ranges)
        self.job_writes[id(job)] = writes
        for bag, (addr, data) in enumerate(writes):
            if failed is None or bag < failed:
                self.image.write(addr, data)
            else:
                self.image.either(addr, data)
        if failed is None:
            return result
        return m.Result(m.ST_WRITE_ERROR, result.bags[:failed], failed, 0)

    def watch_rows(self, r, job):
        """Have the testbench check the job's writes against the write of its record."""
        if not job.bags or job.descriptor_error():
            return
        size = job.dim * m.out_elem_bytes(job.out_fmt)
        first = job.out_base & ~(m.LINE - 1)
        last = (job.out_base + job.out_stride * (len(job.bags) - 1) + size - 1) | (m.LINE - 1)
        slot = (r.cpl_tail + len(r.pending)) % r.cpl_size
        self.cmd("ROWS", r.cpl_base + m.CPL_BYTES * slot, first, last)

    def doorbell(self, ring):
        self.write(ring_reg(ring, DESC_TAIL), self.rings[ring].tail)

    def expect_records(self, ring, count, free=True, limit=POLL_LIMIT, image=True, mask=None):
        """Wait for count more records, compare them, then free them.

        Once no job is pending the memory is compared with the expected image, unless image is
        False, which leaves the comparison to a later call. A mask compares only its set bits of
        every record, for fields that the specification leaves to a set of values."""
        r = self.rings[ring]
        target = (r.cpl_tail + count) % r.cpl_size
        self.poll(ring_reg(ring, CPL_TAIL), target, limit=limit)
        for _ in range(count):
            job, result, slot = r.pending.pop(0)
            rec = record_of(result, slot)
            addr = r.cpl_base + m.CPL_BYTES * r.cpl_tail
            if mask is None:
                self.cmd("M", addr, int.from_bytes(rec, "little"))
                self.image.write(addr, rec)
            else:
                self.cmd("MM", addr, int.from_bytes(rec, "little"), mask)
                for k in range(m.CPL_BYTES):
                    if (mask >> (8 * k)) & 0xFF == 0xFF:
                        self.image.write(addr + k, rec[k:k + 1])
                    else:
                        self.image.free(addr + k, 1)
            r.cpl_tail = (r.cpl_tail + 1) % r.cpl_size
            r.done += 1
        if free:
            self.free_records(ring)
        if image and self.training and not any(x.pending for x in self.rings.values()):
            self.check_image()

    def free_records(self, ring):
        r = self.rings[ring]
        r.cpl_head = r.cpl_tail
        self.write(ring_reg(ring, CPL_HEAD), r.cpl_head)

    def submit_abortable(self, ring, jobs, doorbell=True):
        """Submit jobs that software may abort, so the stream may end at any bag boundary."""
        seg = self.segments[-1]
        first = sum(1 for item in seg if item[0] == "J" and item[1] == ring)
        start = len(seg)
        results = self.submit(ring, jobs, doorbell)
        for n in range(start, len(seg)):
            if seg[n][0] == "J":
                seg[n] = ("J", ring, 1)
        for k, job in enumerate(jobs):
            self.abortable[id(job)] = first + k
        self.row_beats_exact = False
        return results

    def expect_aborted(self, ring, count, require=True):
        """Wait for count records of abortable jobs and check each against the bags streamed."""
        r = self.rings[ring]
        target = (r.cpl_tail + count) % r.cpl_size
        self.poll(ring_reg(ring, CPL_TAIL), target)
        for _ in range(count):
            job, result, slot = r.pending.pop(0)
            self.cmd("CPLABORT", r.cpl_base + m.CPL_BYTES * r.cpl_tail, ring, self.abortable[id(job)],
                     len(job.bags), slot, int(require))
            self.image.free(r.cpl_base + m.CPL_BYTES * r.cpl_tail, m.CPL_BYTES)
            for addr, data in self.job_writes.get(id(job), []):
                self.image.downgrade(addr, len(data))
            if self.training and hasattr(job, "out_stride") and result.status == m.ST_OK:
                # The rows below the record's bag count are written exactly, the rest never
                self.cmd("CUT", job.out_base, job.out_stride, job.dim * m.out_elem_bytes(job.out_fmt),
                         len(job.bags))
            r.cpl_tail = (r.cpl_tail + 1) % r.cpl_size
            r.done += 1

    def drop_record(self, ring):
        """The next job's record is lost on a failed write, so CPL_TAIL stays."""
        return self.rings[ring].pending.pop(0)

    def slverr_clear(self):
        self.error_ranges.clear()
        self.write_error_ranges.clear()
        self.cmd("ERRCLR")

    # Reads of a job that ends early
    def slow_range(self, lo, hi, extra):
        """Reads that start in [lo, hi] take extra cycles more, on top of slow(). Of several such
        ranges that hold a read's address, the largest extra applies."""
        self.cmd("SLOWADD", lo, hi, extra)

    def index_ar_gap(self, percent):
        """The index port alone holds ARREADY low in this percent of cycles."""
        self.cmd("IDXARGAP", percent)

    def wait_index_read(self, lo, hi, limit=POLL_LIMIT):
        """Wait until the index port has accepted a read that touches [lo, hi]."""
        self.cmd("WAITAR", lo, hi, limit)

    def wait_index_request(self, lo, hi, limit=POLL_LIMIT):
        """Wait until the index port presents a read that touches [lo, hi], accepted or not."""
        self.cmd("WAITARV", lo, hi, limit)

    def watch_job_reads(self, ring, job):
        """Have the testbench check that the next job of the ring writes its record only after its
        last index-port read beat, and reads its arrays no more after that."""
        r = self.rings[ring]
        slot = (r.cpl_tail + len(r.pending)) % r.cpl_size
        spans = job_arrays(job)
        spans += [(1, 0)] * (3 - len(spans))
        self.cmd("JOBWATCH", r.cpl_base + m.CPL_BYTES * slot, *[x for span in spans for x in span])

    def check_job_reads(self):
        """Every watched record written, each job seen reading its arrays."""
        self.cmd("JOBCHECK")

    def check_stream_done(self):
        self.cmd("SINKDONE")

    def check_ids(self):
        cfg = self.cfg
        self.read(REG_ID, 0x4355534C)
        self.read(REG_VERSION, (VERSION_MAJOR << 16) | VERSION_MINOR)
        build0 = (cfg["jobs"] << 24) | (cfg["lanes"] << 16) | (cfg["reducers"] << 8) | cfg["ports"]
        self.read(REG_BUILD0, build0)
        self.read(REG_BUILD1, cfg["reads"] | (int(self.training) << 16), 0x1FFFF)
        self.read(REG_BUILD2, cfg["cache_lines"])

    # Output files
    def finish(self, workdir):
        self.cmd("END")
        if self.row_beats_exact:
            self.metrics["row_beats"] = dict(label="row beats read", op="==", limit=self.row_beats)
        os.makedirs(workdir, exist_ok=True)
        self.mem.dump(os.path.join(workdir, "mem.hex"))
        with open(os.path.join(workdir, "program.txt"), "w") as f:
            f.write("\n".join(self.prog) + "\n")
        with open(os.path.join(workdir, "expect.txt"), "w") as f:
            for n, seg in enumerate(self.segments):
                f.write(f"S {n:x}\n")
                for item in seg:
                    if item[0] == "J":
                        flag = " 1" if len(item) > 2 and item[2] else ""
                        f.write(f"J {item[1]:x}{flag}\n")
                    else:
                        _, ring, data, keep, last, user = item[:6]
                        alt = f" {item[6]:0128x}" if len(item) > 6 else ""
                        f.write(f"B {ring:x} {data:0128x} {keep:016x} {last:x} {user:09x}{alt}\n")
        for name, lines in self.images:
            m.Image.dump(self.mem, lines, os.path.join(workdir, name))
        with open(os.path.join(workdir, "meta.json"), "w") as f:
            json.dump(dict(metrics=self.metrics, max_cycles=self.max_cycles, notes=self.notes), f)


# Helpers shared by the test cases

def record_of(result, slot):
    if hasattr(result, "record"):
        return result.record(slot)
    return m.completion_record(result, slot)


def random_bags(rng, count, lo, hi, rows, pad=None, pad_frac=0.0):
    bags = []
    for _ in range(count):
        n = int(rng.integers(lo, hi + 1))
        bag = [int(x) for x in rng.integers(0, rows, n)]
        if pad is not None and pad_frac > 0:
            bag = [pad if rng.random() < pad_frac else i for i in bag]
        bags.append(bag)
    return bags


def busy_memory(s, tready=60):
    """Out-of-order memory with 100 to 600 cycles and ready gaps on every channel."""
    s.memory_timing(100, 600, ar_gap=20, r_gap=10, w_gap=20)
    s.tready(tready)
    if s.training:
        s.write_timing(aw_gap=100 - tready, w_gap=100 - tready)


def run_jobs(s, jobs, ring=0, ids=True):
    """One ring, every job queued at once, every record and beat checked."""
    if ids:
        s.check_ids()
    s.setup_ring(ring, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    s.submit(ring, jobs)
    s.expect_records(ring, len(jobs))
    s.check_stream_done()


def job_arrays(job, beat=16):
    """Offsets, indices and weights arrays of a job, widened to whole index-port beats."""
    osz = 8 if job.offset64 else 4
    isz = 8 if job.index64 else 4
    spans = [(job.offsets_addr, job.offsets_addr + osz * len(job.offsets) - 1),
             (job.indices_addr, job.indices_addr + isz * max(job.base_pos + len(job.flat), 1) - 1)]
    if job.weights_en:
        spans.append((job.weights_addr, job.weights_addr + 4 * max(job.base_pos + len(job.flat), 1) - 1))
    return [(lo & ~(beat - 1), hi | (beat - 1)) for lo, hi in spans]


def bus_error_result(job, result, ranges, beat=16):
    """Cut a model result at the first index, weight or offset beat that answers with an error.

    A failed offsets beat whose first entry of the job is offsets[k] stops at bag max(k - 1, 0),
    position 0. A failed index or weight beat stops at the bag of the first position that it holds."""
    def bad(addr):
        first = addr & ~(beat - 1)
        return any(first <= hi and lo <= first + beat - 1 for lo, hi in ranges)

    if not ranges:
        return result
    cut = None
    osz = 8 if job.offset64 else 4
    for k in range(len(job.offsets)):
        if bad(job.offsets_addr + osz * k):
            cut = (max(k - 1, 0), 0)
            break
    isz = 8 if job.index64 else 4
    for b in range(len(job.bags)):
        if cut is not None and b >= cut[0]:
            break
        start, end = job.offsets[b], job.offsets[b + 1]
        hit = None
        for p in range(max(end - start, 0)):
            q = start + p
            if bad(job.indices_addr + isz * q) or (job.weights_en and bad(job.weights_addr + 4 * q)):
                hit = (b, p)
                break
        if hit is not None:
            cut = hit
            break
    if cut is None or result.status == m.ST_DESC:
        return result
    f, pos = cut
    if result.status != m.ST_OK and (result.error_bag, result.error_pos) < (f, pos):
        return result
    return m.Result(m.ST_READ_ERROR, result.bags[:f], f, pos)
