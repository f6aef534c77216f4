# Curassow-SLS reference model

import math
import struct

import ml_dtypes
import numpy as np

F32 = np.float32
QNAN32 = 0x7FC00000
QNAN16 = 0x7E00
QNANBF16 = 0x7FC0

ROW_FP32, ROW_FP16, ROW_BF16, ROW_INT8, ROW_INT4, ROW_E4M3, ROW_E5M2 = range(7)
FP8_TYPES = {ROW_E4M3: ml_dtypes.float8_e4m3fn, ROW_E5M2: ml_dtypes.float8_e5m2}
POOL_SUM, POOL_WEIGHTED, POOL_MEAN, POOL_MAX = range(4)
OUT_FP32, OUT_BF16, OUT_FP16 = range(3)

ST_OK = 0x00
ST_DESC = 0x01
ST_OFFSET_ORDER = 0x02
ST_BAG_TOO_LONG = 0x03
ST_OUT_OF_RANGE = 0x04
ST_READ_ERROR = 0x05
ST_ABORTED = 0x06
ST_WRITE_ERROR = 0x07

MAX_BAG = 1 << 24
# Bags longer than this are pooled on arrays
LONG_BAG = 1 << 16
DESC_BYTES = 128
CPL_BYTES = 16
LINE = 64
ADDR_MASK = (1 << 64) - 1


# Float32 helpers on uint32 bit patterns

def as_f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(F32)


def as_bits(values):
    return np.asarray(values, dtype=F32).view(np.uint32)


QNAN_F32 = as_f32(np.uint32(QNAN32))


def canon(values):
    out = np.array(values, dtype=F32, copy=True)
    out[np.isnan(out)] = QNAN_F32
    return out


def f32_add(a, b):
    with np.errstate(all="ignore"):
        return canon(a + b)


def _quiet_add(a, b):
    """f32_add for callers that already ignore floating-point errors."""
    return canon(a + b)


def f32_mul(a, b):
    with np.errstate(all="ignore"):
        return canon(a * b)


def f32_max(a, b):
    """IEEE 754-2019 maximum: NaN wins, +0 above -0."""
    with np.errstate(all="ignore"):
        out = np.where(a > b, a, b).astype(F32)
        both_zero = (a == 0) & (b == 0)
        neg = np.signbit(a) & np.signbit(b)
        out = np.where(both_zero, np.where(neg, F32(-0.0), F32(0.0)), out).astype(F32)
        out[np.isnan(a) | np.isnan(b)] = QNAN_F32
    return out


def reciprocal(n):
    with np.errstate(all="ignore"):
        return F32(1.0) / F32(n)


# Sparse byte memory

ZERO_LINE = bytes(LINE)


class Memory:
    def __init__(self):
        self.lines = {}

    def write(self, addr, data):
        data = bytes(data)
        lines = self.lines
        size = len(data)
        pos = 0
        while pos < size:
            line = (addr + pos) & ~(LINE - 1)
            start = (addr + pos) - line
            take = min(LINE - start, size - pos)
            buf = lines.get(line)
            if buf is None:
                buf = lines[line] = bytearray(LINE)
            buf[start:start + take] = data[pos:pos + take]
            pos += take

    def read(self, addr, length):
        if length <= 0:
            return b""
        first = addr & ~(LINE - 1)
        last = (addr + length - 1) & ~(LINE - 1)
        get = self.lines.get
        data = b"".join(get(line, ZERO_LINE) for line in range(first, last + LINE, LINE))
        return data[addr - first:addr - first + length]

    def dump(self, path):
        # Print each line as one little-endian number, most significant byte first
        with open(path, "w") as f:
            f.write("".join(f"{line:016x} {self.lines[line][::-1].hex()}\n" for line in sorted(self.lines)))


class Image:
    """Expected writes of the block over a loaded memory, per byte: written exactly, written or
    left as loaded (either), or not specified (free)."""

    def __init__(self):
        self.lines = {}   # line address: [value bytearray, written mask, either mask, free mask]

    def _mark(self, addr, data, length, kind):
        pos = 0
        while pos < length:
            a = (addr + pos) & ADDR_MASK
            line = a & ~(LINE - 1)
            start = a - line
            take = min(LINE - start, length - pos)
            entry = self.lines.setdefault(line, [bytearray(LINE), 0, 0, 0])
            bits = ((1 << take) - 1) << start
            if data is not None:
                entry[0][start:start + take] = data[pos:pos + take]
            if kind == 1:
                entry[2] &= ~bits
                entry[3] &= ~bits
            entry[kind] |= bits
            pos += take

    def write(self, addr, data):
        self._mark(addr, bytes(data), len(data), 1)

    def either(self, addr, data):
        self._mark(addr, bytes(data), len(data), 2)

    def free(self, addr, length):
        self._mark(addr, None, length, 3)

    def downgrade(self, addr, length):
        """Bytes written exactly so far become written or left as loaded."""
        self._mark(addr, None, length, 2)

    def snapshot(self):
        return {k: [bytearray(v[0]), v[1], v[2], v[3]] for k, v in self.lines.items()}

    @staticmethod
    def overlay(base, lines):
        """Memory as expected: the loaded image with every written or either byte applied."""
        out = Memory()
        out.lines = {k: bytearray(v) for k, v in base.lines.items()}
        for line, (value, wrote, either, _) in lines.items():
            buf = out.lines.setdefault(line, bytearray(LINE))
            _apply(buf, value, wrote | either)
        return out

    @staticmethod
    def dump(base, lines, path):
        """Lines of "address value written either free" for the testbench's image check."""
        with open(path, "w") as f:
            for line in sorted(lines):
                value, wrote, either, free = lines[line]
                buf = bytearray(base.lines.get(line, bytes(LINE)))
                _apply(buf, value, wrote | either)
                f.write(f"{line:016x} {buf[::-1].hex()} {wrote:016x} {either:016x} {free:016x}\n")


def _apply(buf, value, mask):
    """Copy the bytes of value that mask selects into buf."""
    if mask == (1 << LINE) - 1:
        buf[:] = value
        return

    # Copy each run of selected bytes as one slice
    pos = 0
    while mask:
        skip = (mask & -mask).bit_length() - 1
        mask >>= skip
        pos += skip
        run = (~mask & (mask + 1)).bit_length() - 1
        buf[pos:pos + run] = value[pos:pos + run]
        mask >>= run
        pos += run


class Allocator:
    """Bump allocator for test buffers, with an optional odd start offset."""

    def __init__(self, base=0x1000_0000):
        self.next = base

    def alloc(self, size, align=64, skew=0):
        addr = (self.next + align - 1) // align * align + skew
        self.next = addr + size + 256
        return addr


# Row formats

def row_bytes(fmt, dim):
    if fmt == ROW_FP32:
        return 4 * dim
    if fmt in (ROW_FP16, ROW_BF16):
        return 2 * dim
    if fmt == ROW_INT8:
        return dim + 4
    if fmt in FP8_TYPES:
        return dim
    return (dim + 1) // 2 + 4


def fp8_special(fmt, code):
    """NaN or infinity code of an FP8 format."""
    if fmt == ROW_E4M3:
        return code & 0x7F == 0x7F
    return code & 0x7C == 0x7C


def fp8_codes(fmt, dim, rng, every_code=False):
    """Random FP8 codes, finite unless every_code is set."""
    codes = rng.integers(0, 256, dim, dtype=np.uint8)
    if every_code:
        return codes
    special = np.array([fp8_special(fmt, c) for c in codes], bool)
    # Move NaN and infinity codes one exponent down, to finite codes of the same sign
    step = 0x08 if fmt == ROW_E4M3 else 0x04
    codes[special] -= step
    return codes


def encode_row(fmt, values, rng, every_code=False):
    """Bytes of one row from float values (quantized and FP8 formats draw random codes)."""
    dim = len(values)
    if fmt in FP8_TYPES:
        return fp8_codes(fmt, dim, rng, every_code).tobytes()
    if fmt == ROW_FP32:
        return np.asarray(values, dtype=F32).tobytes()
    if fmt == ROW_FP16:
        return np.asarray(values, dtype=np.float16).tobytes()
    if fmt == ROW_BF16:
        return np.asarray(values, dtype=ml_dtypes.bfloat16).tobytes()
    scale = np.float16(rng.uniform(-0.05, 0.05))
    bias = np.float16(rng.uniform(-1.0, 1.0))
    tail = np.array([scale, bias], dtype=np.float16).tobytes()
    if fmt == ROW_INT8:
        return rng.integers(0, 256, dim, dtype=np.uint8).tobytes() + tail
    codes = rng.integers(0, 256, (dim + 1) // 2, dtype=np.uint8)
    if dim % 2:
        codes[-1] &= 0x0F
    return codes.tobytes() + tail


def decode_row(fmt, raw, dim):
    """Widen or dequantize one row into float32, NaNs canonical."""
    if fmt == ROW_FP32:
        return canon(np.frombuffer(raw, dtype=F32, count=dim))
    if fmt == ROW_FP16:
        return canon(np.frombuffer(raw, dtype=np.float16, count=dim).astype(F32))
    if fmt == ROW_BF16:
        return canon(np.frombuffer(raw, dtype=ml_dtypes.bfloat16, count=dim).astype(F32))
    if fmt in FP8_TYPES:
        return canon(np.frombuffer(raw, dtype=FP8_TYPES[fmt], count=dim).astype(F32))
    if fmt == ROW_INT8:
        codes = np.frombuffer(raw, dtype=np.uint8, count=dim).astype(F32)
        tail = raw[dim:dim + 4]
    else:
        packed = np.frombuffer(raw, dtype=np.uint8, count=(dim + 1) // 2)
        codes = np.empty(2 * len(packed), dtype=np.uint8)
        codes[0::2] = packed & 0x0F
        codes[1::2] = packed >> 4
        codes = codes[:dim].astype(F32)
        tail = raw[(dim + 1) // 2:(dim + 1) // 2 + 4]
    scale, bias = np.frombuffer(tail, dtype=np.float16).astype(F32)
    return f32_add(f32_mul(np.full(dim, scale, F32), codes), np.full(dim, bias, F32))


# Output formats

def encode_output(fmt, values):
    values = canon(values)
    if fmt == OUT_FP32:
        return values.tobytes()
    if fmt == OUT_FP16:
        with np.errstate(all="ignore"):
            half = values.astype(np.float16).view(np.uint16).copy()
        half[np.isnan(values)] = QNAN16
        return half.tobytes()
    brain = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    brain[np.isnan(values)] = QNANBF16
    return brain.tobytes()


def out_elem_bytes(fmt):
    return 4 if fmt == OUT_FP32 else 2


# Pooling in the fixed order

def chunk_partial(rows, combine):
    """Rows in index order: the first is loaded, the rest added in turn."""
    # Add a chunk's rows as one accumulate, which takes them strictly in turn in float32. A NaN
    # stays a NaN through later adds, so canonical NaNs at the end match those of each add.
    if combine in (f32_add, _quiet_add) and len(rows) > 1:
        with np.errstate(all="ignore"):
            return canon(np.add.accumulate(np.stack(rows), axis=0, dtype=F32)[-1])
    acc = None
    for row in rows:
        acc = row.copy() if acc is None else combine(acc, row)
    return acc


def tree_combine(partials, combine):
    """Pairwise, level by level in chunk order; an odd node is carried up."""
    level = list(partials)
    if not level:
        return None
    while len(level) > 1:
        nxt = []
        for i in range(0, len(level) - 1, 2):
            left, right = level[i], level[i + 1]
            if left is None:
                nxt.append(right)
            elif right is None:
                nxt.append(left)
            else:
                nxt.append(combine(left, right))
        if len(level) % 2:
            nxt.append(level[-1])
        level = nxt
    return level[0]


def stack_combine(partials, combine):
    """The merge unit's stack scheme, used to cross-check tree_combine."""
    stack = []
    for part in partials:
        stack.append([0, part])
        while len(stack) >= 2 and stack[-1][0] == stack[-2][0]:
            right = stack.pop()
            left = stack.pop()
            stack.append([left[0] + 1, _join(left[1], right[1], combine)])
    while len(stack) >= 2:
        right = stack.pop()
        left = stack.pop()
        stack.append([left[0] + 1, _join(left[1], right[1], combine)])
    return stack[0][1] if stack else None


def _join(left, right, combine):
    if left is None:
        return right
    if right is None:
        return left
    return combine(left, right)


def sum_error_ok(terms, result):
    """Recursive-summation bound against float64: |s - S| <= gamma(n-1) sum|x|."""
    n = len(terms)
    if n < 2:
        return True
    mat = np.vstack(terms).astype(np.float64)
    if not np.all(np.isfinite(mat)):
        return True
    return bound_ok(n, mat.sum(axis=0), np.abs(mat).sum(axis=0), result)


def bound_ok(n, exact, magnitude, result):
    """The same bound from the float64 sum and the sum of magnitudes of n finite terms."""
    if n < 2 or not np.all(np.isfinite(result)):
        return True
    unit = 2.0 ** -24
    gamma = (n - 1) * unit / (1 - (n - 1) * unit)
    bound = gamma * magnitude
    # Subnormal results carry an absolute error of up to half an ulp of the smallest subnormal per add
    bound += (n - 1) * 2.0 ** -150
    return bool(np.all(np.abs(result.astype(np.float64) - exact) <= bound))


# Jobs

class Job:
    """One forward job: table, bags, options, and where everything lives in memory."""

    def __init__(self, rng, alloc, bags, dim, rows=None, row_fmt=ROW_FP32, stride=None,
                 table_skew=0, pool=POOL_SUM, out_fmt=OUT_FP32, log2_chunk=4,
                 index64=False, offset64=False, weights=None, pad_index=None,
                 bounds_abort=False, irq=False, first_offset=0, offsets=None,
                 values="mixed", desc_override=None, table=None, out_base=None, out_stride=None,
                 cache_no_alloc=False, cache_invalidate=False):
        self.rng = rng
        self.dim = dim
        self.row_fmt = row_fmt
        self.pool = pool
        self.out_fmt = out_fmt
        self.log2_chunk = log2_chunk
        self.index64 = index64
        self.offset64 = offset64
        self.pad_en = pad_index is not None
        self.pad_index = pad_index if pad_index is not None else 0
        self.bounds_abort = bounds_abort
        self.irq = irq
        self.bags = [list(b) for b in bags]
        self.values = values
        self.desc_override = desc_override or {}
        self.weights_en = weights is not None or pool == POOL_WEIGHTED
        self.out_base = out_base
        self.out_stride = out_stride
        self.cache_no_alloc = cache_no_alloc
        self.cache_invalidate = cache_invalidate

        # Table: shared with another job, or placed here
        rbytes = row_bytes(row_fmt, dim)
        if table is not None:
            self.rows, self.stride, self.table_base = table
        else:
            self.rows = rows if rows is not None else 1024
            self.stride = stride if stride is not None else rbytes
            self.table_base = alloc.alloc(self.rows * self.stride + 64, 64, table_skew)
        self.row_len = rbytes

        # Offsets, indices and weights
        positions = sum(len(b) for b in self.bags)
        if offsets is None:
            offsets = [first_offset]
            for bag in self.bags:
                offsets.append(offsets[-1] + len(bag))
        self.offsets = offsets
        self.flat = [i for bag in self.bags for i in bag]
        self.base_pos = first_offset
        isz = 8 if index64 else 4
        osz = 8 if offset64 else 4
        self.offsets_addr = alloc.alloc(osz * len(offsets), 64, osz * int(rng.integers(0, 4)))
        total_pos = first_offset + positions
        self.indices_addr = alloc.alloc(isz * max(total_pos, 1), 64, isz * int(rng.integers(0, 4)))
        if self.weights_en:
            if weights is None:
                weights = rng.standard_normal(positions).astype(F32)
            self.weights = np.asarray(weights, dtype=F32)
            self.weights_addr = alloc.alloc(4 * max(total_pos, 1), 64, 4 * int(rng.integers(0, 4)))
        else:
            self.weights = None
            self.weights_addr = 0

    def control_word(self):
        word = self.dim & 0x7FF
        word |= (self.row_fmt & 7) << 12
        word |= int(self.offset64) << 16
        word |= int(self.index64) << 17
        word |= int(self.weights_en) << 18
        word |= int(self.pad_en) << 19
        word |= (self.pool & 3) << 20
        word |= (self.out_fmt & 3) << 22
        word |= (self.log2_chunk & 0xF) << 24
        word |= int(self.bounds_abort) << 28
        word |= int(self.irq) << 31
        return word

    def descriptor(self):
        fields = {
            "table_base": self.table_base, "row_count": self.rows, "row_stride": self.stride,
            "control": self.control_word(), "bag_count": len(self.bags),
            "pad_index": self.pad_index, "offsets_addr": self.offsets_addr,
            "indices_addr": self.indices_addr, "weights_addr": self.weights_addr,
            "out_base": self.out_base or 0, "out_stride": self.out_stride or 0,
            "cache": self.cache_bits(),
        }
        fields.update(self.desc_override)
        desc = bytearray(DESC_BYTES)
        struct.pack_into("<QIII", desc, 0x00, fields["table_base"], fields["row_count"],
                         fields["row_stride"], fields["control"])
        struct.pack_into("<I", desc, 0x14, fields["bag_count"])
        struct.pack_into("<QQQQ", desc, 0x18, fields["pad_index"], fields["offsets_addr"],
                         fields["indices_addr"], fields["weights_addr"])
        struct.pack_into("<QII", desc, 0x38, fields["out_base"], fields["out_stride"], fields["cache"])
        return bytes(desc)

    def cache_bits(self):
        """Word 0x44 bits 2 (no-allocate) and 3 (invalidate before start)."""
        return int(self.cache_no_alloc) << 2 | int(self.cache_invalidate) << 3

    def row_values(self):
        rng = self.rng
        dim = self.dim
        if self.values == "small_int":
            return rng.integers(-8, 9, dim).astype(F32)
        scale = np.exp2(rng.integers(-12, 13, dim)).astype(F32)
        return (rng.standard_normal(dim) * scale).astype(F32)

    def place(self, mem, table_rows=None):
        """Write table rows (those referenced), offsets, indices and weights."""
        used = {i for i in self.flat if 0 <= i < self.rows}
        if table_rows is not None:
            used |= set(table_rows)
        for i in sorted(used):
            raw = encode_row(self.row_fmt, self.row_values(), self.rng, self.values == "every_code")
            mem.write(self.table_base + i * self.stride, raw)
        osz = 8 if self.offset64 else 4
        offsets = [off & ((1 << 8 * osz) - 1) for off in self.offsets]
        mem.write(self.offsets_addr, struct.pack(f"<{len(offsets)}{'Q' if self.offset64 else 'I'}", *offsets))
        isz = 8 if self.index64 else 4
        data = bytearray()
        for idx in self.flat:
            data += (idx & ((1 << 8 * isz) - 1)).to_bytes(isz, "little")
        mem.write(self.indices_addr + isz * self.base_pos, data)
        if self.weights_en:
            mem.write(self.weights_addr + 4 * self.base_pos, self.weights.tobytes())

    def descriptor_error(self):
        fields = dict(control=self.control_word(), offsets_addr=self.offsets_addr,
                      indices_addr=self.indices_addr, weights_addr=self.weights_addr)
        fields.update(self.desc_override)
        ctl = fields["control"]
        dim = ctl & 0x7FF
        row_fmt = (ctl >> 12) & 7
        pool = (ctl >> 20) & 3
        out_fmt = (ctl >> 22) & 3
        log2c = (ctl >> 24) & 0xF
        op = (ctl >> 29) & 3
        weights_en = (ctl >> 18) & 1
        osz = 8 if (ctl >> 16) & 1 else 4
        isz = 8 if (ctl >> 17) & 1 else 4
        bad = dim == 0 or dim > 1024
        bad |= log2c < 4 or log2c > 12
        bad |= row_fmt == 7
        bad |= pool == POOL_WEIGHTED and not weights_en
        bad |= out_fmt == 3
        bad |= op != 0
        bad |= fields["offsets_addr"] % osz != 0
        bad |= fields["indices_addr"] % isz != 0
        bad |= bool(weights_en) and fields["weights_addr"] % 4 != 0
        return bad


class Result:
    def __init__(self, status, bags, error_bag=0, error_pos=0):
        self.status = status
        self.bags = bags            # list of (values, zeroed) for emitted bags
        self.error_bag = error_bag
        self.error_pos = error_pos

    @property
    def zeroed(self):
        return any(z for _, z in self.bags)


def evaluate(job, mem, error_ranges=(), check_bound=True):
    """Expected pooled rows and status of one job from the memory image."""
    # Ignore floating-point errors once for the whole job, because entering the state for each add
    # took a large share of the model's time
    with np.errstate(all="ignore"):
        return _evaluate(job, mem, error_ranges, check_bound)


def _evaluate(job, mem, error_ranges, check_bound):
    if job.descriptor_error():
        return Result(ST_DESC, [])
    combine = f32_max if job.pool == POOL_MAX else _quiet_add
    chunk = 1 << job.log2_chunk
    out = []
    for b in range(len(job.bags)):
        start, end = job.offsets[b], job.offsets[b + 1]
        if end < start:
            return Result(ST_OFFSET_ORDER, out, b, 0)
        if end - start > MAX_BAG:
            return Result(ST_BAG_TOO_LONG, out, b, 0)

        if end - start > LONG_BAG:
            pooled = long_bag(job, mem, error_ranges, start, end, check_bound)
            if pooled[0] != ST_OK:
                return Result(pooled[0], out, b, pooled[1])
            out.append(pooled[1:])
            continue

        # Rows of the bag in index order, None for padding
        rows = []
        zeroed = False
        count = 0
        for p in range(end - start):
            pos = start + p
            idx = job.flat[pos - job.base_pos]
            if job.pad_en and idx == job.pad_index:
                rows.append(None)
                continue
            count += 1
            if idx >= job.rows:
                if job.bounds_abort:
                    return Result(ST_OUT_OF_RANGE, out, b, p)
                rows.append(np.zeros(job.dim, F32))
                zeroed = True
                continue
            addr = job.table_base + idx * job.stride
            if _hits(addr, job.row_len, error_ranges):
                return Result(ST_READ_ERROR, out, b, p)
            row = decode_row(job.row_fmt, mem.read(addr, job.row_len), job.dim)
            if job.pool == POOL_WEIGHTED:
                row = f32_mul(np.full(job.dim, job.weights[pos - job.base_pos], F32), row)
            rows.append(row)

        # Chunks in index order, then the pairwise tree
        partials = []
        for c in range(0, len(rows), chunk):
            partials.append(chunk_partial([r for r in rows[c:c + chunk] if r is not None], combine))
        pooled = tree_combine(partials, combine)
        if pooled is None:
            pooled = np.zeros(job.dim, F32)
        elif check_bound and job.pool != POOL_MAX:
            terms = [r for r in rows if r is not None]
            if not sum_error_ok(terms, pooled):
                raise AssertionError(f"bag {b}: sum outside the recursive-summation bound")
        if job.pool == POOL_MEAN and count:
            pooled = f32_mul(pooled, np.full(job.dim, reciprocal(count), F32))
        out.append((pooled, zeroed))
    return Result(ST_OK, out)


def long_bag(job, mem, error_ranges, start, end, check_bound=True):
    """One bag of evaluate() on arrays: the same rows, adds and order, for bags of millions.

    Returns (status, error position) on an error, else (ST_OK, pooled row, zeroed)."""
    combine = f32_max if job.pool == POOL_MAX else f32_add
    chunk = 1 << job.log2_chunk
    n = end - start
    first = start - job.base_pos
    idx = np.array(job.flat[first:first + n], dtype=np.uint64)
    pad = idx == np.uint64(job.pad_index) if job.pad_en else np.zeros(n, bool)
    outside = ~pad & (idx >= np.uint64(job.rows))
    live = ~pad & ~outside

    # Decode each distinct row once; the last table row is the zeroed one
    distinct, inverse = np.unique(idx[live], return_inverse=True)
    table = np.zeros((len(distinct) + 1, job.dim), F32)
    failed = np.zeros(len(distinct) + 1, bool)
    for k, i in enumerate(distinct):
        addr = job.table_base + int(i) * job.stride
        failed[k] = _hits(addr, job.row_len, error_ranges)
        table[k] = decode_row(job.row_fmt, mem.read(addr, job.row_len), job.dim)
    row_id = np.full(n, len(distinct), np.int64)
    row_id[live] = inverse

    # The first failing position decides, as in the scalar loop
    bad = failed[row_id] & live
    if job.bounds_abort:
        bad |= outside
    if bad.any():
        pos = int(np.argmax(bad))
        return (ST_OUT_OF_RANGE if outside[pos] else ST_READ_ERROR, pos)

    # Positions as [chunk number, place in chunk], padded out with empty positions
    count = -(-n // chunk)
    spare = count * chunk - n
    row_id = np.concatenate([row_id, np.zeros(spare, np.int64)]).reshape(count, chunk)
    used = np.concatenate([~pad, np.zeros(spare, bool)]).reshape(count, chunk)
    zero = np.concatenate([outside, np.zeros(spare, bool)]).reshape(count, chunk)
    if job.pool == POOL_WEIGHTED:
        weight = np.concatenate([job.weights[first:first + n], np.zeros(spare, F32)]).reshape(count, chunk)

    # Fold every chunk in index order at once
    acc = np.zeros((count, job.dim), F32)
    begun = np.zeros(count, bool)
    exact = np.zeros(job.dim, np.float64)
    magnitude = np.zeros(job.dim, np.float64)
    finite = True
    for k in range(chunk):
        take = used[:, k]
        if not take.any():
            continue
        rows = table[row_id[:, k]]
        if job.pool == POOL_WEIGHTED:
            # Zeroed rows are not weighted
            rows = np.where(zero[:, k, None], rows, f32_mul(weight[:, k, None], rows))
        joined = combine(acc, rows)
        acc = np.where((take & begun)[:, None], joined, np.where(take[:, None], rows, acc))
        begun |= take
        if check_bound and job.pool != POOL_MAX:
            terms = rows[take].astype(np.float64)
            finite = finite and bool(np.all(np.isfinite(terms)))
            exact += terms.sum(axis=0)
            magnitude += np.abs(terms).sum(axis=0)

    pooled = tree_combine([acc[c] if begun[c] else None for c in range(count)], combine)
    terms = int(used.sum())
    if pooled is None:
        pooled = np.zeros(job.dim, F32)
    elif check_bound and job.pool != POOL_MAX and finite and not bound_ok(terms, exact, magnitude,
                                                                          pooled):
        raise AssertionError("long bag: sum outside the recursive-summation bound")
    if job.pool == POOL_MEAN and terms:
        pooled = f32_mul(pooled, np.full(job.dim, reciprocal(terms), F32))
    return (ST_OK, pooled, bool(outside.any()))


def _hits(addr, length, ranges):
    if not ranges:
        return False
    first = addr & ~(LINE - 1)
    last = (addr + length - 1) | (LINE - 1)
    return any(first <= hi and lo <= last for lo, hi in ranges)


def stream_beats(job, result, ring):
    """Output beats: (tdata int, tkeep int, tlast, tuser int)."""
    beats = []
    elem = out_elem_bytes(job.out_fmt)
    total = job.dim * elem
    nbeats = (total + 63) // 64
    for bag, (values, zeroed) in enumerate(result.bags):
        raw = encode_output(job.out_fmt, values)
        for k in range(nbeats):
            piece = raw[64 * k:64 * k + 64]
            keep = (1 << len(piece)) - 1
            data = int.from_bytes(piece, "little")
            user = (ring << 33) | (int(zeroed) << 32) | bag
            beats.append((data, keep, int(k == nbeats - 1), user))
    return beats


def pooled_row_addr(job, bag):
    return (job.out_base + bag * job.out_stride) & ADDR_MASK


def output_writes(job, result):
    """Training variant: each emitted bag's pooled row at output base + bag x output stride."""
    return [(pooled_row_addr(job, bag), encode_output(job.out_fmt, values))
            for bag, (values, _) in enumerate(result.bags)]


def write_error_bag(job, result, ranges):
    """Lowest emitted bag whose pooled row holds a line of an error range, or None."""
    size = job.dim * out_elem_bytes(job.out_fmt)
    for bag in range(len(result.bags)):
        if _hits(pooled_row_addr(job, bag), size, ranges):
            return bag
    return None


def completion_record(result, desc_index):
    word0 = (result.status & 0xFF) | (int(result.zeroed) << 8) | ((desc_index & 0xFFFF) << 16)
    return struct.pack("<IIII", word0, len(result.bags), result.error_bag, result.error_pos)


def row_beats(job):
    """Row-port beats the job reads (non-padding, in-range rows)."""
    total = 0
    for idx in job.flat:
        if job.pad_en and idx == job.pad_index:
            continue
        if idx >= job.rows:
            continue
        addr = job.table_base + idx * job.stride
        first = addr & ~(LINE - 1)
        total += (addr + job.row_len - first + LINE - 1) // LINE
    return total
