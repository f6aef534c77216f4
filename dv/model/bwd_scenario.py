# Backward jobs in test scenarios

import contextlib
import os

import bwd_model as bm
import sls_model as m
from scenario import CPL_TAIL, ring_reg

MODE_EXACT, MODE_CUT, MODE_PREFIX = 0, 1, 2
PAGE = 4096


class Table:
    """A table that several jobs share: each row and state word is placed once."""

    def __init__(self, s, rows, dim, table_format=bm.TABLE_FP32, stride=None, skew=0, state_skew=0,
                 align=64):
        self.rows = rows
        self.dim = dim
        self.table_format = table_format
        self.size = (2 if table_format == bm.TABLE_BF16 else 4) * dim
        self.stride = self.size if stride is None else stride
        self.base = s.alloc.alloc(rows * self.stride + 64, align, skew)
        self.state_base = s.alloc.alloc(4 * rows + 64, 64, 4 * state_skew)
        self.placed = set()
        self.states = set()

    def row_addr(self, index):
        return (self.base + index * self.stride) & m.ADDR_MASK

    def watch(self, s, states=()):
        """Check that no read of a row (or of the given rows' state lines) overtakes a write to it."""
        assert self.base % m.LINE == 0 and self.stride % m.LINE == 0 and self.size <= self.stride
        log = write_log(s)
        log.watch(self.base, self.base + self.rows * self.stride - 1)
        for i in states:
            log.watch(self.state_base + 4 * i, self.state_base + 4 * i + 3)

    @contextlib.contextmanager
    def keep(self, mem, rows, states):
        """Let a job place its data, then put back the rows and state words placed before."""
        saved = {i: mem.read(self.row_addr(i), self.size) for i in self.placed}
        saved_states = {i: mem.read(self.state_base + 4 * i, 4) for i in self.states}
        yield
        for i, raw in saved.items():
            mem.write(self.row_addr(i), raw)
        for i, raw in saved_states.items():
            mem.write(self.state_base + 4 * i, raw)
        self.placed |= rows
        self.states |= states


class Job(bm.BackwardJob):
    """A backward job whose submission records its expected image and write sequences."""

    def __init__(self, s, bags, dim, table=None, mode=MODE_EXACT, **kw):
        if table is not None:
            kw.update(table=(table.rows, table.stride, table.base), table_format=table.table_format,
                      state_base=table.state_base)
            dim = table.dim
        super().__init__(s.rng, s.alloc, bags, dim, **kw)
        self.shared = table
        self.mode = mode

    def place(self, mem, table_rows=None):
        if self.shared is None:
            super().place(mem, table_rows)
            return
        rows = set(self.named_rows()) | set(table_rows or ())
        states = rows if self.optimizer == bm.OPT_ADAGRAD else set()
        with self.shared.keep(mem, rows, states):
            super().place(mem, table_rows)

    def expect(self, s):
        """Result from the memory as this job finds it; expected image and write log entries."""
        before = s.memory_now()
        res = bm.evaluate_backward(self, before, s.error_ranges, s.write_error_ranges, s.training)
        log = write_log(s)
        s.job_writes[id(self)] = []
        if res.unspecified:
            for addr, length in res.unspecified:
                s.expect_free(addr, length)
                log.open(addr, length)
            return res
        self.log_id = log.job(self.mode, len(self.bags))
        for u in res.updates:
            if u.state_addr is not None:
                log.write(self.log_id, u, u.state_addr, u.state_data, before)
            log.write(self.log_id, u, u.row_addr, u.row_data, before)
            if self.mode == MODE_EXACT:
                if u.state_addr is not None:
                    s.expect_write(u.state_addr, u.state_data)
                s.expect_write(u.row_addr, u.row_data)
        if self.mode != MODE_EXACT:
            self.free_named(s)
        return res

    def free_named(self, s):
        for i in self.named_rows():
            s.expect_free(self.row_addr(i), self.row_size())
            if self.optimizer == bm.OPT_ADAGRAD:
                s.expect_free(self.state_addr(i), 4)


def forward_on(s, table, **kw):
    """A forward job that reads a shared table as the jobs before it left it."""
    fmt = m.ROW_BF16 if table.table_format == bm.TABLE_BF16 else m.ROW_FP32
    job = s.job(dim=table.dim, row_fmt=fmt, table=(table.rows, table.stride, table.base), **kw)
    original = job.place

    def place(mem, table_rows=None):
        rows = {i for i in job.flat if not (job.pad_en and i == job.pad_index) and i < job.rows}
        with table.keep(mem, rows, set()):
            original(mem, table_rows)
    job.place = place
    return job


# Expected write sequences for the testbench's write log

class WriteLog:
    def __init__(self):
        self.jobs = []          # [mode, record address, slot, bags]
        self.segments = {}      # address: [length, open, initial bytes, [(job, bag, pos, bytes)]]
        self.watched = []       # (first, last) of ranges whose reads must wait for earlier writes

    def job(self, mode, bags):
        self.jobs.append([mode, 0, 0, bags])
        return len(self.jobs) - 1

    def write(self, job, update, addr, data, before):
        """One row or state write, cut at 4 KB pages as the write port splits it."""
        pos = 0
        while pos < len(data):
            take = min(len(data) - pos, PAGE - (addr + pos) % PAGE)
            start = addr + pos
            seg = self.segments.get(start)
            if seg is None:
                seg = [take, False, before.read(start, take), []]
                self.segments[start] = seg
            if seg[0] != take:
                raise ValueError(f"write log: segment {start:x} written with {take} and {seg[0]} bytes")
            seg[3].append((job, update.bag, update.pos, data[pos:pos + take]))
            pos += take

    def open(self, addr, length):
        """Bytes that a failed job may leave with any value: their segments accept any later write."""
        for start, seg in self.segments.items():
            if start < addr + length and addr < start + seg[0]:
                seg[1] = True

    def record(self, job, addr, slot):
        self.jobs[job][1] = addr
        self.jobs[job][2] = slot

    def prefix(self, job):
        self.jobs[job][0] = MODE_PREFIX

    def watch(self, first, last):
        """Reads of these bytes must not start while a write to their lines awaits its response.

        Use it only where no other data shares those lines."""
        self.watched.append((first, last))

    def dump(self, workdir):
        if self.watched:
            with open(os.path.join(workdir, "hazard.txt"), "w") as f:
                for first, last in self.watched:
                    f.write(f"{first:x} {last:x}\n")
        path = os.path.join(workdir, "wlog.txt")
        ordered = sorted(self.segments.items())
        for (a, sa), (b, _) in zip(ordered, ordered[1:]):
            if a + sa[0] > b:
                raise ValueError(f"write log: segments at {a:x} and {b:x} overlap")
        with open(path, "w") as f:
            for n, (mode, addr, slot, bags) in enumerate(self.jobs):
                f.write(f"J {n} {mode} {addr:x} {slot} {bags}\n")
            for start, (length, is_open, init, writes) in ordered:
                f.write(f"S {start:x} {length} {int(is_open)} {init.hex()}\n")
                for job, bag, pos, data in writes:
                    f.write(f"V {job} {bag} {pos} {data.hex()}\n")


def write_log(s):
    """The scenario's write log, written next to the images when the scenario finishes."""
    if not hasattr(s, "write_log"):
        s.write_log = WriteLog()
        finish = s.finish

        def finish_with_log(workdir):
            finish(workdir)
            s.write_log.dump(workdir)
        s.finish = finish_with_log
    return s.write_log


# Jobs that end early at a point the test cannot know

def expect_backward_aborted(s, ring):
    """Wait for the record of an abortable backward job; the write log checks it at the end."""
    r = s.rings[ring]
    target = (r.cpl_tail + 1) % r.cpl_size
    s.poll(ring_reg(ring, CPL_TAIL), target)
    job, _, slot = r.pending.pop(0)
    addr = r.cpl_base + m.CPL_BYTES * r.cpl_tail
    s.image.free(addr, m.CPL_BYTES)
    write_log(s).record(job.log_id, addr, slot)
    r.cpl_tail = target
    r.done += 1
    s.free_records(ring)
    if not any(x.pending for x in s.rings.values()):
        s.check_image()


def reset_backward(s, cycles=8):
    """Reset with backward jobs in flight: their rows hold some prefix of their updates."""
    log = write_log(s)
    for r in s.rings.values():
        for job, _, _ in r.pending:
            if isinstance(job, Job):
                job.free_named(s)
                if hasattr(job, "log_id"):
                    log.prefix(job.log_id)
    s.reset(cycles)
