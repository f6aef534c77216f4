# Backward pass reference model

import struct

import numpy as np
import softfloatpy as sf

import sls_model as m

F32 = np.float32

OP_FORWARD, OP_BACKWARD = 0, 1
OPT_SGD, OPT_ADAGRAD = 0, 1
TABLE_FP32, TABLE_BF16 = 0, 1
ST_WRITE_ERROR = 0x07

IDX_BEAT = 16
ONE = 0x3F800000


# Correctly rounded scalar operations on bit patterns

def _soft(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def _from_soft(value):
    raw = int.from_bytes(value.to_bytes(), "big")
    if (raw & 0x7F800000) == 0x7F800000 and (raw & 0x7FFFFF):
        return m.QNAN32
    return raw


def _near_even():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def div_bits(a, b):
    _near_even()
    return _from_soft(sf.f32_div(_soft(a), _soft(b)))


def sqrt_bits(a):
    _near_even()
    return _from_soft(sf.f32_sqrt(_soft(a)))


def add_bits(a, b):
    return int(m.as_bits(m.f32_add(m.as_f32(np.uint32([a])), m.as_f32(np.uint32([b]))))[0])


def mul_bits(a, b):
    return int(m.as_bits(m.f32_mul(m.as_f32(np.uint32([a])), m.as_f32(np.uint32([b]))))[0])


def f32_bits(value):
    return int(np.array([value], F32).view(np.uint32)[0])


def reciprocal_bits(n):
    return div_bits(ONE, f32_bits(n))


# Element-wise operations on float32 arrays

def f32_sub(a, b):
    return m.f32_add(a, -np.asarray(b, F32))


def widen_bf16(raw, dim):
    half = np.frombuffer(raw, dtype=np.uint16, count=dim).astype(np.uint32)
    return (half << 16).view(F32)


def round_bf16(values):
    """Round to nearest even on the bit pattern, overflow to infinity, canonical NaN."""
    values = np.asarray(values, F32)
    bits = values.view(np.uint32).astype(np.uint64)
    half = ((bits + 0x7FFF + ((bits >> 16) & 1)) >> 16) & 0xFFFF
    half[np.isnan(values)] = m.QNANBF16
    return half.astype(np.uint16)


def ordered_sum(terms, log2_chunk):
    """Chunks of C elements, first loaded and the rest added, chunks combined by the merge stack.

    The chunks are added side by side, one element of each at a time."""
    chunk = 1 << log2_chunk
    count = len(terms)
    chunks = (count + chunk - 1) // chunk
    acc = terms[0::chunk].copy()
    for t in range(1, min(chunk, count)):
        column = terms[t::chunk]
        acc[:len(column)] = m.f32_add(acc[:len(column)], column)
    return m.stack_combine([acc[k:k + 1] for k in range(chunks)], m.f32_add)


# Jobs

class BackwardJob(m.Job):
    """A backward job: the forward job's table and batch, plus gradients, optimizer and state."""

    def __init__(self, rng, alloc, bags, dim, optimizer=OPT_SGD, table_format=TABLE_FP32,
                 lr=None, eps=None, grad_stride=None, grad_skew=None, state_base=None,
                 desc_row_fmt=m.ROW_FP32, grads="normal", states="random", **kw):
        row_fmt = m.ROW_BF16 if table_format == TABLE_BF16 else m.ROW_FP32
        super().__init__(rng, alloc, bags, dim, row_fmt=row_fmt, **kw)
        self.optimizer = optimizer
        self.table_format = table_format
        self.desc_row_fmt = desc_row_fmt
        self.lr = f32_bits(rng.uniform(0.01, 0.5)) if lr is None else lr
        self.eps = f32_bits(1e-6) if eps is None else eps
        self.grad_kind = grads
        self.state_kind = states

        # Gradient rows of every bag, at any byte alignment
        count = len(self.bags)
        if grad_skew is None:
            grad_skew = int(rng.integers(0, 64))
        self.grad_stride = 4 * dim + int(rng.integers(0, 3)) * 4 + 3 if grad_stride is None else grad_stride
        self.grad_base = alloc.alloc(max(count, 1) * max(self.grad_stride, 4 * dim) + 64, 64, grad_skew)

        # One state word per table row
        if state_base is None:
            state_base = alloc.alloc(4 * self.rows + 64, 64, 4 * int(rng.integers(0, 16)))
        self.state_base = state_base

    def control_word(self):
        saved = self.row_fmt
        self.row_fmt = self.desc_row_fmt
        word = super().control_word()
        self.row_fmt = saved
        return word | (OP_BACKWARD << 29)

    def descriptor(self):
        desc = bytearray(super().descriptor())
        fields = {"optimizer": self.optimizer, "table_format": self.table_format,
                  "grad_base": self.grad_base, "grad_stride": self.grad_stride, "lr": self.lr,
                  "eps": self.eps, "state_base": self.state_base}
        fields.update(self.desc_override)
        struct.pack_into("<I", desc, 0x44, (fields["optimizer"] & 1) | ((fields["table_format"] & 1) << 1)
                         | self.cache_bits())
        struct.pack_into("<QIII", desc, 0x48, fields["grad_base"], fields["grad_stride"], fields["lr"],
                         fields["eps"])
        struct.pack_into("<Q", desc, 0x60, fields["state_base"])
        return bytes(desc)

    def row_addr(self, index):
        return (self.table_base + index * self.stride) & ((1 << 64) - 1)

    def state_addr(self, index):
        return (self.state_base + 4 * index) & ((1 << 64) - 1)

    def grad_addr(self, bag):
        return (self.grad_base + bag * self.grad_stride) & ((1 << 64) - 1)

    def grad_values(self):
        dim = self.dim
        if self.grad_kind == "small_int":
            return self.rng.integers(-4, 5, dim).astype(F32)
        values = (self.rng.standard_normal(dim) * np.exp2(self.rng.integers(-6, 4, dim))).astype(F32)
        if self.grad_kind == "special":
            bits = values.view(np.uint32)
            pick = self.rng.integers(0, 12, dim)
            bits[pick == 0] = self.rng.integers(1, 0x800000, int((pick == 0).sum()))
            bits[pick == 1] = 0x80000000
            bits[pick == 2] = 0x7FC00001
            bits[pick == 3] = 0xFF800000
        return values

    def state_value(self):
        if self.state_kind == "zero":
            return 0
        if self.state_kind == "special":
            return int(self.rng.choice([0, 0x80000000, 0x7F800000, 0x00000001, 0x7F7FFFFF, 0xBF800000,
                                        0x7FC00001]))
        return f32_bits(self.rng.uniform(0.0, 4.0))

    def place(self, mem, table_rows=None):
        """Table rows, offsets, indices and weights as the forward job, then gradients and state."""
        super().place(mem, table_rows)
        for b in range(len(self.bags)):
            mem.write(self.grad_addr(b), self.grad_values().tobytes())
        if self.optimizer == OPT_ADAGRAD:
            used = {i for i in self.flat if 0 <= i < self.rows}
            if table_rows is not None:
                used |= set(table_rows)
            for i in sorted(used):
                mem.write(self.state_addr(i), struct.pack("<I", self.state_value()))

    def named_rows(self):
        """In-range, non-padding indices of the whole batch."""
        return sorted({i for i in self.flat if not (self.pad_en and i == self.pad_index) and i < self.rows})

    def row_size(self):
        return (2 if self.table_format == TABLE_BF16 else 4) * self.dim


def descriptor_error(job, training=True):
    """Descriptor rules for either kind of job, from the fields as they are placed."""
    desc = job.descriptor()
    ctl = struct.unpack_from("<I", desc, 0x10)[0]
    opt = struct.unpack_from("<I", desc, 0x44)[0] & 1
    state_base = struct.unpack_from("<Q", desc, 0x60)[0]
    offsets_addr, indices_addr, weights_addr = struct.unpack_from("<QQQ", desc, 0x20)
    dim = ctl & 0x7FF
    row_fmt = (ctl >> 12) & 7
    osz = 8 if (ctl >> 16) & 1 else 4
    isz = 8 if (ctl >> 17) & 1 else 4
    weights_en = (ctl >> 18) & 1
    pool = (ctl >> 20) & 3
    out_fmt = (ctl >> 22) & 3
    log2c = (ctl >> 24) & 0xF
    op = (ctl >> 29) & 3
    bad = dim == 0 or dim > 1024
    bad |= log2c < 4 or log2c > 12
    bad |= row_fmt == 7 or out_fmt == 3 or op > 1
    bad |= pool == m.POOL_WEIGHTED and not weights_en
    bad |= op == OP_BACKWARD and (not training or pool == m.POOL_MAX)
    bad |= op == OP_BACKWARD and opt == OPT_ADAGRAD and state_base % 4 != 0
    bad |= offsets_addr % osz != 0 or indices_addr % isz != 0
    bad |= bool(weights_en) and weights_addr % 4 != 0
    return bool(bad)


class Update:
    """One applied update: its batch position and the bytes it writes."""

    def __init__(self, bag, pos, index, row_addr, row_data, state_addr=None, state_data=None):
        self.bag = bag
        self.pos = pos
        self.index = index
        self.row_addr = row_addr
        self.row_data = row_data
        self.state_addr = state_addr
        self.state_data = state_data


class BackwardResult:
    def __init__(self, status, bags, error_bag=0, error_pos=0, zeroed=False, updates=(), memory=None,
                 unspecified=()):
        self.status = status
        self.bags_emitted = bags
        self.error_bag = error_bag
        self.error_pos = error_pos
        self.zeroed = zeroed
        self.updates = list(updates)   # in batch order
        self.memory = memory           # expected image after the job
        self.unspecified = list(unspecified)   # (addr, bytes) whose content is not specified

    def record(self, desc_index):
        word0 = (self.status & 0xFF) | (int(self.zeroed) << 8) | ((desc_index & 0xFFFF) << 16)
        return struct.pack("<IIII", word0, self.bags_emitted, self.error_bag, self.error_pos)


def _lines_hit(addr, length, ranges, beat=m.LINE):
    first = addr & ~(beat - 1)
    last = (addr + length - 1) | (beat - 1)
    return any(first <= hi and lo <= last for lo, hi in ranges)


def _offset_stop(job, read_errors):
    """The first offset error as (bag, status), or None."""
    stop = None
    osz = 8 if job.offset64 else 4
    for k in range(len(job.offsets)):
        if _lines_hit(job.offsets_addr + osz * k, osz, read_errors, IDX_BEAT):
            stop = (max(k - 1, 0), m.ST_READ_ERROR)
            break
    for b in range(len(job.bags)):
        if stop is not None and b >= stop[0]:
            break
        start, end = job.offsets[b], job.offsets[b + 1]
        if end < start:
            return (b, m.ST_OFFSET_ORDER)
        if end - start > m.MAX_BAG:
            return (b, m.ST_BAG_TOO_LONG)
    return stop


def gradient_of(job, grad, bag_count, weight):
    """g for one index position: G, mul(w, G) or mul(G, fl(1 / n))."""
    dim = job.dim
    if job.pool == m.POOL_WEIGHTED:
        return m.f32_mul(np.full(dim, weight, F32), grad)
    if job.pool == m.POOL_MEAN:
        return m.f32_mul(grad, np.full(dim, m.as_f32(np.uint32(reciprocal_bits(bag_count))), F32))
    return m.canon(grad)


def square_sum(job, g):
    """S, the ordered sum of the squares of g, as a bit pattern."""
    return int(m.as_bits(ordered_sum(m.f32_mul(g, g), job.log2_chunk))[0])


def adagrad_rate(job, total, state):
    """New state s and rate k of one Adagrad update, as bit patterns."""
    mean = mul_bits(total, reciprocal_bits(job.dim))
    state = add_bits(state, mean)
    rate = div_bits(job.lr, add_bits(sqrt_bits(state), job.eps))
    return state, rate


def evaluate_backward(job, mem, read_errors=(), write_errors=(), training=True):
    """Expected record, updates in batch order and memory image of one backward job.

    read_errors are ranges answered with SLVERR on reads (16-byte beats on the index port, 64-byte
    lines on the row port) and write_errors those answered with SLVERR on writes. The input memory is
    left as it is."""
    image = m.Memory()
    image.lines = {k: bytearray(v) for k, v in mem.lines.items()}
    if descriptor_error(job, training):
        return BackwardResult(m.ST_DESC, 0, memory=image)

    dim = job.dim
    isz = 8 if job.index64 else 4
    bf16 = job.table_format == TABLE_BF16
    size = job.row_size()
    offset_stop = _offset_stop(job, read_errors)
    updates = []
    zeroed = False

    def stop(status, bag, pos, unspecified=False):
        named = []
        if unspecified:
            for i in job.named_rows():
                named.append((job.row_addr(i), size))
                if job.optimizer == OPT_ADAGRAD:
                    named.append((job.state_addr(i), 4))
        return BackwardResult(status, bag, bag, pos, zeroed, updates, image, named)

    for b in range(len(job.bags)):
        if offset_stop is not None and offset_stop[0] == b:
            return stop(offset_stop[1], b, 0)
        start, end = job.offsets[b], job.offsets[b + 1]
        positions = range(start - job.base_pos, end - job.base_pos)
        indices = [job.flat[q] for q in positions]
        count = sum(1 for i in indices if not (job.pad_en and i == job.pad_index))
        grad = None
        total = None

        for p, q in enumerate(positions):
            index = indices[p]
            pos = start + p
            if _lines_hit(job.indices_addr + isz * pos, isz, read_errors, IDX_BEAT) or (
                    job.weights_en and _lines_hit(job.weights_addr + 4 * pos, 4, read_errors, IDX_BEAT)):
                return stop(m.ST_READ_ERROR, b, p, True)
            if job.pad_en and index == job.pad_index:
                continue
            if index >= job.rows:
                if job.bounds_abort:
                    return stop(m.ST_OUT_OF_RANGE, b, p)
                zeroed = True
                continue

            # Gradient row, read once before the bag's first update
            if grad is None:
                if _lines_hit(job.grad_addr(b), 4 * dim, read_errors):
                    return stop(m.ST_READ_ERROR, b, p, True)
                grad = np.frombuffer(image.read(job.grad_addr(b), 4 * dim), F32).copy()
            weight = job.weights[q] if job.weights_en else F32(1.0)
            g = gradient_of(job, grad, count, weight)

            # Optimizer state, then the row
            row_addr = job.row_addr(index)
            state_addr = state_data = None
            if job.optimizer == OPT_ADAGRAD:
                state_addr = job.state_addr(index)
                if _lines_hit(state_addr, 4, read_errors):
                    return stop(m.ST_READ_ERROR, b, p, True)
                state = struct.unpack("<I", image.read(state_addr, 4))[0]
                if total is None or job.pool == m.POOL_WEIGHTED:
                    total = square_sum(job, g)
                new_state, rate = adagrad_rate(job, total, state)
                state_data = struct.pack("<I", new_state)
            else:
                rate = job.lr
            if _lines_hit(row_addr, size, read_errors):
                return stop(m.ST_READ_ERROR, b, p, True)
            raw = image.read(row_addr, size)
            values = widen_bf16(raw, dim) if bf16 else np.frombuffer(raw, F32).copy()
            step = m.f32_mul(np.full(dim, m.as_f32(np.uint32(rate)), F32), g)
            values = f32_sub(values, step)
            row_data = round_bf16(values).tobytes() if bf16 else values.tobytes()

            # Apply, unless a write fails
            if _lines_hit(row_addr, size, write_errors) or (
                    state_addr is not None and _lines_hit(state_addr, 4, write_errors)):
                return stop(ST_WRITE_ERROR, b, p, True)
            if state_addr is not None:
                image.write(state_addr, state_data)
            image.write(row_addr, row_data)
            updates.append(Update(b, p, index, row_addr, row_data, state_addr, state_data))

    return BackwardResult(m.ST_OK, len(job.bags), 0, 0, zeroed, updates, image)


def lines_of(addr, length):
    first = addr & ~(m.LINE - 1)
    return (addr + length - first + m.LINE - 1) // m.LINE


def row_port_beats(job, result):
    """Row-port beats of a backward job that ran to its end: (all beats, gradient beats).

    Each bag with an update reads its gradient row once, each update reads its row, and each
    Adagrad update also reads its state word."""
    if result.status != m.ST_OK:
        raise ValueError("read beats are known only for a job that completes OK")
    grad = 0
    other = 0
    bags = sorted({u.bag for u in result.updates})
    for b in bags:
        grad += lines_of(job.grad_addr(b), 4 * job.dim)
    for u in result.updates:
        other += lines_of(u.row_addr, job.row_size())
        if u.state_addr is not None:
            other += lines_of(u.state_addr, 4)
    return grad + other, grad
