====================================
Curassow-SLS interface specification
====================================

Design
======

Curassow-SLS is an embedding-bag engine. For every bag of a job it reads the
table rows named by the bag's indices, reduces them into one pooled row and
delivers the pooled rows in bag order. You place jobs as 128-byte descriptors
in up to four descriptor rings in memory, and the block reports the outcome of
every job in a 16-byte completion record that it writes to the ring's
completion queue.

The block reads rows through one, two or four 512-bit AXI4 read ports. A
separate 128-bit AXI4 port reads descriptors, offsets, indices and weights and
writes completion records. The inference variant (``cur_sls_infer``) streams
pooled rows on a 512-bit AXI4-Stream port. The training variant
(``cur_sls_train``) writes pooled rows to memory through a 512-bit AXI4 write
port and also runs backward jobs, which update the table with SGD or row-wise
Adagrad.

Every pooled row is bit-exact. It depends on the job's inputs and its chunk size
C only, never on the build parameters, the load or memory timing, so you can
compute every expected output from this document. Inside the block each bag is
cut into chunks of C indices, the chunks are reduced on several reducers at
once, and a merge tree combines the chunk results in a fixed order.

From version 1.1 each row port can hold a hot-row cache. It answers row reads
of recently read lines from on-chip memory and passes every other read to the
port unchanged, so it saves memory bandwidth and latency on hot rows without
changing any result.

Build parameters
----------------

The build parameters below are visible to software through the BUILD0, BUILD1
and BUILD2 registers. Every other internal size is fixed and does not change any
result.

.. list-table::
   :header-rows: 1
   :widths: 30 20 15 35

   * - Parameter
     - Range
     - Default
     - Effect at the ports
   * - Read ports P
     - 1, 2, 4
     - 4
     - number of row read ports
   * - Reducers
     - 2 to 16
     - 8
     - throughput only
   * - Lanes
     - 8, 16, 32
     - 16
     - throughput only
   * - Reads in flight per port
     - 32 to 256, a power of two
     - 256
     - outstanding row reads per port
   * - Jobs in flight
     - 2 to 8
     - 4
     - jobs admitted and not yet completed, over all rings
   * - Variant
     - inference, training
     - inference
     - output port, backward jobs
   * - Cache lines per port
     - 0, or 256 to 4096, a power of two
     - 1024
     - reads answered by the hot-row cache, 0 builds no cache

Ports
=====

Both variants share one clock, ``clk_i``, and one reset, ``rst_ni``. The port
types are packed structs from the package ``cur_pkg`` and are type parameters of
the top module, so an integration can pass its own struct types with the same
fields.

.. list-table:: Ports of ``cur_sls_infer``
   :header-rows: 1
   :widths: 22 8 25 45

   * - Port
     - Dir
     - Type
     - Protocol
   * - ``clk_i``
     - in
     - 1 bit
     - clock, 575 MHz target
   * - ``rst_ni``
     - in
     - 1 bit
     - active-low reset, asynchronous assertion
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 slave request, 12-bit address, 32-bit data
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 slave response
   * - ``idx_axi_req_o``
     - out
     - ``idx_axi_req_t``
     - AXI4 manager, 128-bit data, 64-bit address, 4-bit ID, read and write
   * - ``idx_axi_rsp_i``
     - in
     - ``idx_axi_rsp_t``
     - responses of the index port
   * - ``row_axi_req_o[P]``
     - out
     - ``row_axi_req_t``
     - AXI4 read manager, 512-bit data, 64-bit address, 8-bit ID
   * - ``row_axi_rsp_i[P]``
     - in
     - ``row_axi_rsp_t``
     - responses of the row ports
   * - ``axis_req_o``
     - out
     - ``axis_req_t``
     - AXI4-Stream master, 512-bit TDATA, TKEEP, TLAST, 35-bit TUSER
   * - ``axis_rsp_i``
     - in
     - ``axis_rsp_t``
     - TREADY
   * - ``irq_o[4]``
     - out
     - 4 bits
     - level interrupt per ring

The training top ``cur_sls_train`` has the same ports except that
``axis_req_o`` and ``axis_rsp_i`` are replaced by a 512-bit AXI4 write manager,
``wr_axi_req_o`` and ``wr_axi_rsp_i`` (AW, W and B channels, 64-bit address).

The structs carry these signals, named in lower case (for example
``ar.addr``, ``ar_valid``, ``r.resp``):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Struct
     - Signals
   * - ``apb_req_t``
     - PSEL, PENABLE, PWRITE, PADDR[11:0], PWDATA[31:0], PSTRB[3:0], PPROT[2:0]
   * - ``apb_rsp_t``
     - PREADY, PRDATA[31:0], PSLVERR
   * - ``row_axi_req_t``
     - AR (ID[7:0], ADDR[63:0], LEN[7:0], SIZE, BURST, CACHE, PROT), ARVALID, RREADY
   * - ``row_axi_rsp_t``
     - ARREADY, R (ID[7:0], DATA[511:0], RESP, LAST), RVALID
   * - ``idx_axi_req_t``
     - AW and AR (ID[3:0], ADDR[63:0], LEN, SIZE, BURST, CACHE, PROT), AWVALID, W (DATA[127:0], STRB[15:0], LAST), WVALID, BREADY, ARVALID, RREADY
   * - ``idx_axi_rsp_t``
     - AWREADY, WREADY, B (ID, RESP), BVALID, ARREADY, R (ID, DATA[127:0], RESP, LAST), RVALID
   * - ``axis_req_t``
     - TDATA[511:0], TKEEP[63:0], TLAST, TUSER[34:0], TVALID
   * - ``axis_rsp_t``
     - TREADY
   * - ``wr_axi_req_t``
     - AW (ID[7:0], ADDR[63:0], LEN[7:0], SIZE, BURST, CACHE, PROT), AWVALID, W (DATA[511:0], STRB[63:0], LAST), WVALID, BREADY
   * - ``wr_axi_rsp_t``
     - AWREADY, WREADY, B (ID[7:0], RESP), BVALID

AXI4 signals that the structs do not carry (lock, QoS, region and user) must be
tied to their default values at integration. The block drives ARCACHE, AWCACHE,
ARPROT and AWPROT with constants that carry no meaning for it.

APB4 port
---------

The register file answers every access with no wait states outside reset, so
PREADY is high in every access phase. An access to an unmapped address returns
PSLVERR with read data 0 and changes nothing. A write to a read-only register is
ignored and returns no error. Registers are 32 bits wide at byte addresses that
are multiples of 4. Write every register with PSTRB all ones, because the result
of a write with other strobes is not specified. PPROT is ignored.

Index port
----------

The 128-bit port carries four streams, each on its own ID. Every transfer uses
INCR bursts of 16-byte beats (ARSIZE and AWSIZE of 4) at an address that is a
multiple of 16, and no burst crosses a 4 KB boundary. Data is little endian, so
byte n of a beat is the memory byte at the beat's address plus n.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - ID
     - Stream
     - Transfers
   * - 0
     - descriptors, completions
     - A descriptor read is one burst of 8 beats (ARLEN 7) at ring base + 128 x head. A completion write is one beat (AWLEN 0, WSTRB all ones, WLAST 1) at queue base + 16 x tail.
   * - 1
     - offsets
     - reads of the offsets array
   * - 2
     - indices
     - reads of the indices array
   * - 3
     - weights
     - reads of the weights array, only when weights are enabled

The memory returns the reads of one ID in order and may interleave data of
different IDs. The block reads the beats that hold the entries it needs and may
read a beat more than once, and it may hold RREADY and BREADY low.

Row read ports
--------------

Row port p issues up to the build's reads in flight at once. Each read has an
ARID that no other outstanding read of the same port uses, ARSIZE of 6 (64
bytes), INCR bursts, an ARADDR that is a multiple of 64 and an ARLEN of at most
63, and it never crosses a 4 KB boundary. The memory may return reads in any
order and interleave their beats. An R beat with RRESP of SLVERR or DECERR makes
the row a read error.

In a build without a cache, RREADY is high in every cycle outside reset, so the
memory can return data at any rate. In a build with a cache, the cache's hit
beats and the memory's beats share one path of one beat a cycle into the block,
so RREADY may be low while the cache has hit beats to return. Neither kind of
beat is held back for good.

For every index that is neither padding nor out of range the block reads the
row's bytes, from its address a to a + S - 1, with S the row size in bytes (see
Rows below). It issues one read for every 4 KB page that the row touches, and
each read covers exactly the 64-byte lines of the page that hold bytes of the
row. Padding and out-of-range indices are never read. The order of reads across
rows is not specified, and neither is the port that reads a row. Reducer r is
fed by port r mod P, or where there are fewer reducers than ports, by every port
p with p mod R = r, so every port of every build carries reads. A reducer fed by
several ports takes each chunk through the one with fewer row beats granted and
not yet reduced, so in a build of three reducers and four ports, ports 0 and 3
share the rows of reducer 0.

In a build without a cache, or with the cache disabled, all reads reach the port
and a row named twice is read twice. With the cache enabled, a read whose lines
are all held by the port's cache is a hit and issues no AR, so a row named twice
may be read twice, once or not at all. A read that is not a hit reaches the port
whole, with the ID, ARADDR and ARLEN given above. The port's HITS counter gives
the beats that were not read from memory (see Counters under Hot-row cache).

Output stream
-------------

Pooled rows leave in bag order within a job, and jobs leave whole, one after
another, in the order in which they were admitted. A pooled row of D elements
of b bytes (4 for FP32, 2 for BF16 and FP16) occupies ceil(D x b / 64) beats.
Every bag starts on a new beat, and element i sits at byte i x b of the bag's
beats, little endian.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Signal
     - Value
   * - TDATA
     - the bag's elements, bytes outside TKEEP carry no meaning
   * - TKEEP
     - all ones, except on the bag's last beat, which keeps the low (D x b mod 64) bytes, or all 64 when that is 0
   * - TLAST
     - high on the bag's last beat
   * - TUSER[31:0]
     - bag sequence number within the job
   * - TUSER[32]
     - zeroed flag, set on every beat of a bag that holds an out-of-range row zeroed under the zero policy
   * - TUSER[34:33]
     - ring of the job

The payload is stable while TVALID is high and TREADY is low. A job that
completes with an error emits the bags given in Errors below, and a job with a
descriptor error emits nothing.

Training write port
-------------------

The training variant writes the pooled row of bag j at output base + j x output
stride, at any byte alignment, with WSTRB set on exactly the row's D x b bytes
(b is the element size given under Output stream). A backward job writes each
updated table row at its own address in the table format and each Adagrad state
word at state base + 4 x index.

Every write burst has AWSIZE of 6 (64 bytes), INCR, an AWADDR that is a multiple
of 64 and an AWLEN of at most 63, and it never crosses a 4 KB boundary. A write
of a row that touches two 4 KB pages is two bursts, and once the first of them
has been issued the second always follows, even after an error. WSTRB is set on
exactly the bytes that the write carries, and every beat of a burst has at least
one strobe set, except in a backward row write whose read failed. There the
beats from the first one without strobes to the row's last have none (see
Backward errors). W beats follow the order of the AW transfers, and the block
never starts a burst's W beats before its AW transfer. Up to 128 writes are
outstanding at once, a row of two bursts counting as one. The AW of a further
write waits until the last response of an earlier one has been taken and, in a
build with a cache, snooped. The cycle bounds under Errors that hold with
AWREADY high also assume that fewer than 128 writes are outstanding. The block
chooses the AWIDs, no two outstanding bursts share one, and the memory may
return B responses in any order. In a build without a cache BREADY is high in
every cycle outside reset. In a build with a cache the caches snoop each burst
when its B response arrives (see Coherence under Hot-row cache), and BREADY may
be low while earlier bursts are snooped.

Pooled rows of one job are written in bag order, but their responses and so
their arrival in memory are unordered. A forward job completes after the
responses of all its writes have arrived.

Backward reads
--------------

A backward job reads through row port 0 only. It reads three kinds of data, each
as a row read above (64-byte lines of one 4 KB page per read, ARSIZE 6, INCR):

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Read
     - Bytes
     - When
   * - gradient row of bag b
     - 4D bytes at gradient base + b x gradient stride
     - once per bag, before the bag's first update, and only for a bag with at least one index that updates (after a stop, also for a bag whose updates had entered the hazard table)
   * - table row of index i
     - 4D (FP32) or 2D (BF16) bytes at table base + i x row stride
     - once per update
   * - state word of index i
     - 4 bytes at state base + 4 x i
     - once per Adagrad update, before the row read

Gradient rows may sit at any byte alignment. In mean pooling the index port
reads each bag's indices twice, once to count n and once for the updates.
Table row and state word reads go through port 0's cache like the reads of a
forward job, and gradient reads never do.

Interrupts
----------

``irq_o[r]`` is high while ring r has its interrupt enable set and any bit of
its interrupt status set. It is a level and falls when you clear the status.

Clock and reset
===============

The block has one clock domain and one reset, so no part of it can be reset
alone. Every port is synchronous to the rising edge of ``clk_i``. ``rst_ni``
asserts asynchronously, and the block synchronizes its release, so the logic
leaves reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises.

A reset clears every register to its reset value, so all rings are disabled and
not halted, every pointer and interrupt status is 0 and ``irq_o`` is low. Every
job in flight is dropped without a completion record, and outstanding AXI
transactions are abandoned. Memory keeps what was written before the reset.

A reset also empties the hot-row caches. All lines are invalid, nothing is
pending, pinned or waiting for a hit's data read, and the counters are 0.
CACHE_CTRL and the pin window registers return to 0, so the cache is disabled
until you set its enable.

Every AXI and AXI4-Stream partner of the block must be reset with it and drop
its outstanding transfers, so no response to a transfer from before the reset
reaches the block after it. A fabric that cannot be reset with the block needs a
guard outside the block's reset that completes or drops those transfers.

While ``rst_ni`` is low, and until the internal release, no port accepts or
starts a transfer. PREADY, AWVALID, WVALID, ARVALID, BREADY, RREADY and TVALID
are low, and ``irq_o`` is low. After the release the block starts no transfer
until you enable a ring. An APB transfer whose setup phase falls in the first
cycle after ``rst_ni`` rises completes normally. Its access phase sees PREADY
low until the internal release, and from then on the access is served like any
other.

Registers
=========

The register map has a global part, the hot-row cache's pin windows and
counters, and one window of 16 registers for each of the four rings. Pin window
w sits at 0x040 + 0x10 x w, the counters of row port p at 0x080 + 0x10 x p, and
ring r's registers at 0x100 + 0x40 x r, each plus the offset given below. Every
address outside these is unmapped. Unused bits read 0.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 12 18 10 60

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4355534C
   * - 0x004
     - VERSION
     - RO
     - [31:16] major version, [15:0] minor version. Reads 0x00010002 (version 1.2)
   * - 0x008
     - BUILD0
     - RO
     - [31:24] jobs in flight, [23:16] lanes, [15:8] reducers, [7:0] read ports
   * - 0x00C
     - BUILD1
     - RO
     - [16] training variant, [15:0] reads in flight per port
   * - 0x010
     - IRQ_SUMMARY
     - RO
     - [3:0] ``irq_o``
   * - 0x014
     - BUILD2
     - RO
     - [15:0] cache lines per port, 0 in a build without a cache
   * - 0x020
     - CACHE_CTRL
     - RW
     - [0] enable of the caches of all ports. Writing 0 while it is 1 also invalidates them
   * - 0x024
     - CACHE_CMD
     - WO
     - write 1 to act, reads 0: [0] invalidate, [1] unpin, [2] clear the counters

The default inference build reads 0x04100804 from BUILD0, 0x00000100 from
BUILD1 and 0x00000400 from BUILD2.

.. list-table:: Pin window registers (offset within window w, w = 0 to 3)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Content
   * - 0x0
     - PIN_BASE_LO
     - RW
     - window base address [31:6], bits [5:0] read 0
   * - 0x4
     - PIN_BASE_HI
     - RW
     - window base address [63:32]
   * - 0x8
     - PIN_LINES
     - RW
     - [31:0] lines in the window
   * - 0xC
     - PIN_CTRL
     - RW
     - [0] enable

.. list-table:: Cache counters (offset within port p's group, p = 0 to 3)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Content
   * - 0x0
     - LOOKUPS
     - RO
     - lines looked up
   * - 0x4
     - HITS
     - RO
     - beats returned from the cache
   * - 0x8
     - PIN_OVERFLOWS
     - RO
     - window lines allocated unpinned

Offset 0xC of each counter group is unmapped. The counters of a port that the
build lacks, and every counter of a build without a cache, read 0. In a build
without a cache the other cache registers read back what you write and control
nothing.

.. list-table:: Ring registers (offset within the ring's window)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Content
   * - 0x00
     - CTRL
     - RW
     - [0] enable, [1] abort (write 1 to abort, reads 0), [2] interrupt enable
   * - 0x04
     - STATUS
     - RO
     - [0] halted, [1] busy (jobs of the ring in flight, or head differs from tail)
   * - 0x08
     - DESC_BASE_LO
     - RW
     - descriptor ring base [31:7], bits [6:0] read 0
   * - 0x0C
     - DESC_BASE_HI
     - RW
     - descriptor ring base [63:32]
   * - 0x10
     - DESC_SIZE
     - RW
     - [15:0] entries in the descriptor ring, 1 to 65535
   * - 0x14
     - DESC_TAIL
     - RW
     - [15:0] doorbell, the slot that software fills next
   * - 0x18
     - DESC_HEAD
     - RO
     - [15:0] the slot that the block fetches next
   * - 0x1C
     - CPL_BASE_LO
     - RW
     - completion queue base [31:4], bits [3:0] read 0
   * - 0x20
     - CPL_BASE_HI
     - RW
     - completion queue base [63:32]
   * - 0x24
     - CPL_SIZE
     - RW
     - [15:0] entries in the completion queue, 2 to 65535
   * - 0x28
     - CPL_HEAD
     - RW
     - [15:0] the record that software reads next
   * - 0x2C
     - CPL_TAIL
     - RO
     - [15:0] the record that the block writes next
   * - 0x30
     - IRQ_STATUS
     - W1C
     - [0] done, [1] error, [2] halted
   * - 0x34
     - ERR_STATUS
     - RO
     - [7:0] status, [31:16] descriptor index, of the latest error
   * - 0x38
     - ERR_BAG
     - RO
     - error bag of the latest error
   * - 0x3C
     - ERR_POS
     - RO
     - error position of the latest error

Every register other than ID, VERSION and the BUILD registers resets to 0. The
base and size registers take a write only while the ring is disabled and not
busy, and ignore it otherwise. A write to DESC_SIZE also returns DESC_HEAD and
DESC_TAIL to 0, and a write to CPL_SIZE returns CPL_HEAD and CPL_TAIL to 0.
Write DESC_TAIL and CPL_HEAD only with values below their queue's size.

The interrupt status bits are set by these events:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bit
     - Set when
   * - done
     - a job whose descriptor has the interrupt bit set has its completion record written with an OKAY response, whatever its status
   * - error
     - a job's completion record with a status other than 0x00 is written, or the ring halts on a descriptor read error or a completion write error
   * - halted
     - the ring halts, after an abort or on an error

The error registers hold the status, descriptor index, bag and position of the
latest event that set the error bit. Only a new error or a reset changes them.
A ring error (see Ring errors) leaves 0 in ERR_BAG and ERR_POS. When several
events of one ring set the error bit in the same cycle, the registers keep a
completion write error over a descriptor read error, and either of them over a
job's error record.

Rings and jobs
==============

Normal operation
----------------

Set up a ring while it is disabled and not busy. Write the descriptor ring base
(128-byte aligned) and size, and the completion queue base (16-byte aligned)
and size. Then set enable, and interrupt enable if you want ``irq_o``.

To submit jobs, write each descriptor into slot DESC_TAIL of the ring (at
descriptor ring base + 128 x slot), advance the slot modulo the ring size and
write the new value to DESC_TAIL. The ring holds at most size - 1 pending
descriptors, because head equal to tail means that none is pending. A ring of
size 1 therefore never holds a job.

The block fetches a descriptor of ring r when all of these hold:

* the ring is enabled and not halted, and DESC_HEAD differs from DESC_TAIL,
* fewer jobs are in flight, over all rings, than the build allows (BUILD0),
* the ring's unread records plus its jobs in flight are below CPL_SIZE - 1.

Rings that can fetch are served round-robin. A fetch of the slot at DESC_HEAD
starts when the block advances DESC_HEAD modulo the ring size, and from then on
the job is in flight and owns one completion entry. The descriptor read follows,
so it may come after a later disable, abort or ring error.

Jobs complete in the order in which they were admitted, over all rings, so the
jobs of one ring complete in descriptor order. When a job completes, the block
writes its record at completion queue base + 16 x CPL_TAIL. At the clock edge
of the write response's handshake (BVALID and BREADY high) it advances CPL_TAIL
modulo the queue size and sets the interrupt status bits. The record of a
forward job is written only after the last output beat of the job has been
accepted (TREADY) or, in the training variant, after the last write response of
its pooled rows has arrived.

To consume records, read the record at CPL_HEAD and write the next value to
CPL_HEAD. This frees the entry. A queue of size N holds at most N - 1 unread
records, so a ring whose queue is full admits no job until you advance
CPL_HEAD, while the other rings go on.

You may reuse a descriptor slot once you have read the job's completion record.

Disable and abort
-----------------

Clearing enable stops further fetches. The ring's jobs in flight finish
normally, and pending descriptors stay pending.

Writing 1 to abort halts the ring. Enable then reads 0, halted reads 1 and the
halted interrupt status bit is set. Every job of the ring in flight completes
with a record as described in Errors below, the ring fetches nothing more, and
descriptors between head and tail stay pending. Writing enable = 1 clears halted
and resumes fetching at DESC_HEAD. To drop the pending descriptors instead,
write DESC_TAIL with the value of DESC_HEAD. An abort written to a ring that is
already halted has no effect.

Every write to CTRL writes all three bits, including interrupt enable. Set
interrupt enable in each write that should keep it, for example 0x6 to abort
with ``irq_o`` still enabled.

Descriptor
==========

A descriptor is 128 bytes, little endian. Reserved fields are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 12 25 53

   * - Byte
     - Bits
     - Field
     - Values
   * - 0x00
     - 63:0
     - table base
     - any byte address
   * - 0x08
     - 31:0
     - row count
     - rows in the table, an index must be below it
   * - 0x0C
     - 31:0
     - row stride
     - bytes from one row to the next, any value
   * - 0x10
     - 10:0
     - dim D
     - 1 to 1024
   * - 0x10
     - 11
     - reserved
     -
   * - 0x10
     - 14:12
     - row format
     - 0 FP32, 1 FP16, 2 BF16, 3 INT8, 4 INT4, 5 FP8 E4M3, 6 FP8 E5M2
   * - 0x10
     - 15
     - reserved
     -
   * - 0x10
     - 16
     - 64-bit offsets
     - 0 offsets are 32 bits, 1 offsets are 64 bits
   * - 0x10
     - 17
     - 64-bit indices
     - 0 indices are 32 bits, 1 indices are 64 bits
   * - 0x10
     - 18
     - weights enable
     - 1 reads one FP32 weight per index position
   * - 0x10
     - 19
     - padding enable
     - 1 skips indices equal to the padding index
   * - 0x10
     - 21:20
     - pooling
     - 0 sum, 1 weighted sum, 2 mean, 3 max
   * - 0x10
     - 23:22
     - output format
     - 0 FP32, 1 BF16, 2 FP16
   * - 0x10
     - 27:24
     - log2 C
     - 4 to 12, so C is 16 to 4096
   * - 0x10
     - 28
     - bounds policy
     - 0 zero the row and flag it, 1 abort the job
   * - 0x10
     - 30:29
     - op
     - 0 forward, 1 backward (training variant)
   * - 0x10
     - 31
     - interrupt
     - 1 sets the done interrupt status bit on completion
   * - 0x14
     - 31:0
     - bag count B
     - 0 to 2^32 - 1
   * - 0x18
     - 63:0
     - padding index
     - compared with the zero-extended index
   * - 0x20
     - 63:0
     - offsets address
     - aligned to the offset size
   * - 0x28
     - 63:0
     - indices address
     - aligned to the index size
   * - 0x30
     - 63:0
     - weights address
     - aligned to 4 when weights are enabled
   * - 0x38
     - 63:0
     - output base
     - training, address of bag 0's pooled row
   * - 0x40
     - 31:0
     - output stride
     - training, bytes between pooled rows
   * - 0x44
     - 0
     - optimizer
     - training, 0 SGD, 1 row-wise Adagrad
   * - 0x44
     - 1
     - table format
     - training backward, 0 FP32, 1 BF16
   * - 0x44
     - 2
     - no-allocate
     - 1 lets the job's reads hit in the cache but allocate no line
   * - 0x44
     - 3
     - invalidate before start
     - 1 invalidates the caches of all ports after the earlier jobs have finished and before the job starts
   * - 0x48
     - 63:0
     - gradient base
     - training backward, address of bag 0's gradient row
   * - 0x50
     - 31:0
     - gradient stride
     - training backward, bytes between gradient rows
   * - 0x54
     - 31:0
     - lr
     - training backward, FP32 learning rate
   * - 0x58
     - 31:0
     - eps
     - training backward, FP32 Adagrad epsilon
   * - 0x60
     - 63:0
     - Adagrad state base
     - training backward, one FP32 word per table row

The inference variant ignores the fields marked training. A job whose
descriptor breaks one of these rules completes with status 0x01 (descriptor
error) and emits nothing, and the ring goes on:

* D is 0 or above 1024,
* log2 C is outside 4 to 12,
* the row format is 7, the output format is 3, or op is 2 or 3,
* pooling is weighted sum and weights are not enabled,
* op is backward in the inference variant, or op is backward with max pooling,
* op is backward with the Adagrad optimizer and the state base is not a
  multiple of 4,
* the offsets or indices address is not aligned to its element size, or
  weights are enabled and the weights address is not a multiple of 4.

Job data in memory
==================

Offsets, indices and weights
----------------------------

The offsets array holds B + 1 unsigned entries. Bag b holds the index positions
offsets[b] to offsets[b + 1] - 1, so its length is offsets[b + 1] - offsets[b]
and offsets[0] need not be 0. Offset values must be below 2^48. The index at
position q is the unsigned entry at indices address + q x (4 or 8), and with
weights enabled its weight is the FP32 value at weights address + 4 x q. A
32-bit index is zero-extended to 64 bits. A job with B = 0 emits nothing and
completes with status 0x00. It may still read offsets[0], so a read error on that
entry ends it with status 0x05 at bag 0.

An index is padding when padding is enabled and it equals the padding index.
Otherwise it is out of range when it is not below the row count. Padding is
checked first, so a padding index is never out of range. Weights are read
whenever they are enabled, so their read errors count in every pooling mode,
but only weighted sum (and the weighted backward gradient) uses them.

Rows
----

The row of index i starts at address a = table base + i x row stride, computed
modulo 2^64. Rows may overlap and may sit at any byte alignment.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Format
     - Row size S
     - Element e
   * - FP32
     - 4D
     - binary32 at a + 4e
   * - FP16
     - 2D
     - binary16 at a + 2e
   * - BF16
     - 2D
     - bfloat16 at a + 2e
   * - INT8
     - D + 4
     - unsigned byte q at a + e, FP16 scale at a + D, FP16 bias at a + D + 2
   * - INT4
     - ceil(D / 2) + 4
     - unsigned nibble q of the byte at a + floor(e / 2), the low nibble for even e and the high nibble for odd e, FP16 scale at a + ceil(D / 2), FP16 bias 2 bytes later
   * - FP8 E4M3
     - D
     - E4M3 byte at a + e
   * - FP8 E5M2
     - D
     - E5M2 byte at a + e

Completion record
=================

.. list-table::
   :header-rows: 1
   :widths: 10 12 25 53

   * - Byte
     - Bits
     - Field
     - Content
   * - 0x00
     - 7:0
     - status
     - see the status codes below
   * - 0x00
     - 8
     - zeroed
     - an emitted bag holds an out-of-range row zeroed under the zero policy
   * - 0x00
     - 15:9
     - reserved
     - 0
   * - 0x00
     - 31:16
     - descriptor index
     - the ring slot of the job's descriptor
   * - 0x04
     - 31:0
     - bags emitted
     - bags delivered in full
   * - 0x08
     - 31:0
     - error bag
     - the bag of the first error, 0 for status 0x00 and 0x01
   * - 0x0C
     - 31:0
     - error position
     - the index position of the first error within its bag, counted from 0, and 0 for status 0x00 and 0x01

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 90

   * - Code
     - Meaning
   * - 0x00
     - OK
   * - 0x01
     - descriptor error
   * - 0x02
     - offsets not monotonic
   * - 0x03
     - bag over 2^24 indices
   * - 0x04
     - out-of-range index under the abort policy
   * - 0x05
     - read error (SLVERR or DECERR) on an offset, index, weight or row read, on a gradient or state read (training variant), or on a descriptor read (ring error registers only)
   * - 0x06
     - aborted by software
   * - 0x07
     - write error (SLVERR or DECERR) on a pooled-row, table or state write (training variant), or on a completion write (ring error registers only)

Forward pass arithmetic
=======================

All arithmetic is IEEE 754 binary32 with round to nearest even. Subnormal
inputs and results are kept, never flushed. Every NaN result is the canonical
quiet NaN 0x7FC00000, and 0x7E00 in FP16 or 0x7FC0 in BF16 output. The three
operations are these:

* add(x, y) is the binary32 sum. An exact zero sum is +0, except that
  (-0) + (-0) is -0.
* max(x, y) is the IEEE 754-2019 maximum. It is NaN when either input is NaN,
  and +0 is above -0.
* mul(x, y) is the binary32 product.

Pooling uses add for sum, weighted sum and mean, and max for max.

Row values
----------

Each element of a row read from the table becomes one binary32 value x.

1. FP16, BF16, E4M3 and E5M2 elements are widened exactly (see the table below).
   FP32 elements are taken as they are.
2. INT8 and INT4 elements are dequantized as x = add(mul(s, q), t), with s and t
   the row's scale and bias widened exactly and q the unsigned code as an exact
   binary32 value.
3. Under weighted sum pooling, x = mul(w, x), with w the weight of the index
   position.
4. A NaN x is replaced by 0x7FC00000, so even a value that is only loaded or
   carried comes out canonical.

The two FP8 formats are those of the OCP 8-bit floating point specification. A
code is a sign bit S, an exponent field E and a mantissa field M. E4M3 has a bias
of 7 and no infinity, and E5M2 has a bias of 15.

.. list-table:: FP8 codes and their binary32 values
   :header-rows: 1
   :widths: 22 26 26 26

   * - Class
     - E4M3 codes
     - E5M2 codes
     - Value
   * - zero
     - E = 0, M = 0
     - E = 0, M = 0
     - +0 or -0, by S
   * - subnormal
     - E = 0, M = 1 to 7
     - E = 0, M = 1 to 3
     - (-1)^S x M x 2^-9 (E4M3), (-1)^S x M x 2^-16 (E5M2)
   * - normal
     - E = 1 to 15, except E = 15 with M = 7
     - E = 1 to 30
     - (-1)^S x (1 + M / 8) x 2^(E - 7) (E4M3), (-1)^S x (1 + M / 4) x 2^(E - 15) (E5M2)
   * - largest finite
     - E = 15, M = 6 (0x7E, 0xFE)
     - E = 30, M = 3 (0x7B, 0xFB)
     - 448 (E4M3), 57,344 (E5M2), signed by S
   * - infinity
     - none
     - E = 31, M = 0 (0x7C, 0xFC)
     - +inf or -inf, by S
   * - NaN
     - E = 15, M = 7 (0x7F, 0xFF)
     - E = 31, M = 1 to 3
     - 0x7FC00000 at the unpack output

E4M3 codes S.1111.000 to S.1111.110 are finite, from 256 to 448. Every FP8 value is
exact in binary32, and the smallest E4M3 and E5M2 subnormals (2^-9 and 2^-16) are
normal binary32 values.

An out-of-range index under the zero policy gives a row of +0 in every element,
which is not weighted. It takes part in the pooling like any other row, counts
towards the mean and sets the bag's zeroed flag. Padding indices give no row at
all.

Chunks
------

Bag b with length n is cut into m = ceil(n / C) chunks. Chunk k holds the
positions offsets[b] + kC to offsets[b] + min((k + 1)C, n) - 1. The partial of a
chunk is formed from its rows in index order. The first row that is not padding
is loaded as the partial, and every later row r is combined into it as
op(partial, r), element by element. A chunk whose rows are all padding gives an
empty partial. Because the first row is loaded and not added to +0, a bag of one
row of -0 gives -0.

Merge tree
----------

The m partials of a bag combine pairwise, level by level, in chunk order. At
each level the partials are paired as (0, 1), (2, 3) and so on, each pair gives
op(left, right) with the lower chunks on the left, and an odd partial at the end
of a level is carried to the next level unchanged. The levels repeat until one
partial, the root, is left. An empty partial is an identity, so combining it
with a partial x on either side gives x unchanged (not op(x, +0)), and two empty
partials give an empty partial.

The block computes the tree with a stack of (level, partial) pairs, and a model
may do the same, because both give exactly the same result::

   stack = []
   for p in partials:                    # chunk order
       stack.append((0, p))
       while len(stack) > 1 and stack[-1][0] == stack[-2][0]:
           (lvl, right), (_, left) = stack.pop(), stack.pop()
           stack.append((lvl + 1, combine(left, right)))
   while len(stack) > 1:                 # fold from the top down
       (_, right), (lvl, left) = stack.pop(), stack.pop()
       stack.append((lvl, combine(left, right)))
   root = stack[0][1] if stack else EMPTY

A bag of 2^24 indices at C = 16 has 2^20 chunks, so the stack reaches 21
entries.

Pooled row
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Pooled row y
   * - empty root
     - +0 in every element, in every pooling mode. This covers bags of length 0 and bags of padding only.
   * - sum, weighted sum, max
     - y = root
   * - mean
     - y = mul(root, fl(1 / n)), with n the bag's count of positions that are not padding (zeroed out-of-range rows included) and fl(1 / n) correctly rounded to nearest even

The output format then rounds y. FP32 output is y itself. BF16 and FP16 output
round y to nearest even, keep subnormal results and the sign of zero, turn NaN
into the canonical NaN of the format and overflow to infinity (for FP16, any
magnitude of 65520 or more).

Backward pass
=============

A backward job runs in the training variant only. It walks every index position
of every bag in batch order (bag order, then position order) and updates the
table row of each index that is neither padding nor out of range. Padding
indices are skipped. Under the zero policy an out-of-range index updates
nothing, counts towards n and sets the zeroed bit of the record.

Gradient row G_b of bag b is D FP32 values at gradient base + b x gradient
stride. The gradient g of one index position is G_b for sum, mul(w, G_b) for
weighted sum and mul(G_b, fl(1 / n)) for mean, each element by element, with n
as in the forward pass. The table row is FP32 or, with the table format bit
set, BF16. The row format field is ignored apart from the descriptor check, so
formats 5 and 6 are accepted and 7 is a descriptor error as for a forward job. A BF16 row is
widened exactly, updated in FP32 and rounded back to nearest even.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Optimizer
     - Update of row values v_j, j = 0 to D - 1
   * - SGD
     - v_j = sub(v_j, mul(lr, g_j))
   * - row-wise Adagrad
     - S = ordered sum of mul(g_j, g_j), m = mul(S, fl(1 / D)), s = add(s, m), k = div(lr, add(sqrt(s), eps)), v_j = sub(v_j, mul(k, g_j))

Here sub is add with the sign of the second operand flipped, and div and sqrt
are correctly rounded to nearest even. The Adagrad state s of row i is the FP32
word at state base + 4 x i. The ordered sum S uses the forward rule with
elements in place of rows. The D squares are cut into chunks of C elements in
element order, each chunk's first element is loaded and the later ones added,
and the chunk results combine in the merge tree above.

Updates to one row apply in batch order, and each one reads the row and state
written by the previous one, so no update is lost. Updates to different rows
may proceed in any order.

The block tracks rows in flight in a hazard table of 256 entries. The entry of
index i is the remainder of i (as a 64-bit value) divided by
x^8 + x^4 + x^3 + x^2 + 1 over GF(2), which is a CRC-8 with polynomial 0x1D,
no initial value and no final inversion. Rows whose indices differ by a
multiple of 0x11D over GF(2) share an entry (for example rows 0x001, 0x11C and
0x23B share entry 1). An update whose entry is busy waits in a store of 64
parked updates behind the update that holds the entry, and later updates of
other entries go on. Two rows that share an entry are serialized like one row,
which changes timing only. While the parked store is full the index stream
waits. A backward job completes when every read and write that it issued has
been answered.

Rows, state words and gradient rows of one backward job must not share bytes
(for example a row stride below the row size). Where they do, the values of the
shared bytes after the job are not specified, because updates of different
rows are not ordered.

Hot-row cache
=============

In a build with a cache, each row port has its own cache between the block's row
reads and the port. It holds 64-byte lines that earlier reads brought in and
answers a read whose lines it holds from on-chip memory, with no read at the
port. Other reads go to the port unchanged. The cache changes which reads reach
the port and when they do, but not a result (see Results below).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Lines per port
     - the build's cache lines (BUILD2), 256 to 4096, a power of two
   * - Line
     - 64 bytes at a 64-byte aligned address, one beat of a row port
   * - Ways
     - 4
   * - Sets
     - lines per port / 4
   * - Set of a line
     - the line address (byte address / 64) modulo the number of sets
   * - Tag
     - the whole line address
   * - Pin windows
     - 4, shared by all ports
   * - Counters
     - three 32-bit counters per port

A line of the cache is valid when it holds the memory's data, pending when it
has been allocated and its data is on the way from memory, and invalid
otherwise. A line address that no way of its set holds as valid or pending is
absent.

Lookup
------

The cache applies to the row reads of forward jobs and to the table row and
Adagrad state reads of backward jobs. Gradient reads of backward jobs bypass it.
While CACHE_CTRL enable is 0, and for a gradient read, a read goes to the port
unchanged and is not looked up.

Otherwise the cache looks up every line of the read, one line a cycle.

* The read is a hit when all of its lines are valid. No AR reaches the
  port. The cache returns the read's lines from its data memory in address
  order, as beats with the read's ID, RRESP OKAY and RLAST on the last beat. The
  beats of a hit may be interleaved with beats of other reads.
* The read is a miss when any of its lines is pending or absent. The whole read
  goes to the port with its ID, ARADDR and ARLEN, and each beat of the memory
  passes back unchanged, with its data, RRESP and RLAST. A read of three lines
  of which two are valid is a miss and reads all three lines from memory.

A miss goes to the port as soon as its lookup meets its first line that is not
valid. The lookup of its later lines goes on behind the AR and allocates them as
described below, so the AR of a long read can leave up to one cycle a line
earlier than the end of its lookup. The cache accepts no R beat of a read at the
port before the lookup of all of that read's lines has finished, and holds
RREADY low for it. With any memory latency above the longest lookup (ARLEN + 1
cycles and the pipeline's six) RREADY is therefore never held for this reason.

Allocation and fills
--------------------

On a miss, each absent line of the read is allocated as pending, unless the job
is no-allocate or the line's set has no way to give (see Replacement). Lines of
the read that are valid or pending are neither allocated again nor written. The
read that allocated a pending line is its owner, and only the owner's beat for
that line changes it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Beat of a pending line
     - Effect on the line
   * - the owner's beat with OKAY
     - The data is written into the line, and the line becomes valid. A line that was dropped becomes invalid instead.
   * - the owner's beat with SLVERR or DECERR
     - The line becomes invalid.
   * - a beat of any other read, with any response
     - none

Each of these beats is also passed to its read as it arrives, so a fill adds no
latency. A pending line is dropped when a snoop or an invalidation meets it (see
Coherence). Its owner's beat then still reaches the owner's read, but the data
is not kept.

Replacement
-----------

A line is allocated in the first way that this rule gives:

1. the lowest-numbered invalid way with no hit waiting to read it,
2. otherwise the least recently used candidate way by the pseudo-LRU rule
   below, where a candidate is a valid way that is not pinned and has no hit
   waiting to read it.

When no way qualifies, the line is not allocated and the read goes on as an
ordinary miss. Pending and pinned ways, and ways with a hit waiting, are never
replaced. A hit holds each way it will read from the moment it is found
until its beat is read from the data memory, because its beats share the path
into the block with the memory's beats. An invalid way with a hit waiting is
taken only after the hit has read it.

The pseudo-LRU state of a set is three bits. The root bit chooses between the
pair of ways 0 and 1 and the pair of ways 2 and 3, and each pair has a bit that
chooses between its two ways. Each bit points to the side used less recently.
Each lookup that finds its line valid or pending, and each allocation, sets the
bits on the path to the way so that they point away from it. To choose a victim,
the cache walks from the root to the side each bit points to, or to the other
side when the side pointed to holds no candidate.

Pinning
-------

Four pin windows keep the lines of your hottest rows in the caches. Window w is
a range of PIN_LINES lines from the line address that PIN_BASE_HI and
PIN_BASE_LO give, and it applies while its PIN_CTRL enable is set. Line address
L is inside the window when (L - base line address) modulo 2^58 is below
PIN_LINES. A window of 0 lines holds no line, and a window that runs past the
top of the address space continues from address 0.

A line that is allocated inside an enabled window is pinned. Each port fills and
pins its own copy of a window line, on its own first read of the line. A pinned
line is never replaced, so once its first read has filled it, it stays until it
is invalidated (by a snoop, an invalidation, clearing the enable or a reset) or
unpinned. At most three of a set's four ways are pinned. A window line whose set
already has three pinned ways, valid or pending, is allocated unpinned and the
port's PIN_OVERFLOWS counter adds one. A pinned line that becomes invalid loses
its pin, and while its window is enabled, its next read allocates and pins it
again.

Only allocation pins a line. There is no prefetch, so a window line is pinned by
its first read after the window is enabled, and a line that was already valid
or pending when the window was set stays unpinned. Because a window's base and
size take three register writes, clear the window's enable while you change
them.

A window of consecutive lines puts at most ceil(PIN_LINES / sets) lines into any
one set, so a window of up to three quarters of a port's lines never overflows
on its own. For example, if software remaps its hottest IDs to the first rows of
a table, one window from the table base over those rows pins them.

No-allocate
-----------

A job whose descriptor has the no-allocate bit set looks up its reads and hits
like any other job, but a miss allocates no line, inside a pin window or not.
Use it for a table that is cold or read only once, so that its reads do not
replace lines that other jobs use.

Enable and commands
-------------------

CACHE_CTRL enable is 0 after reset. When you set it, lookups start with the
next read, and no line is valid. When you clear it, the caches are invalidated
as by the invalidate command, and later reads go to the port without a lookup.

A write of 1 to a CACHE_CMD bit acts on the caches of all ports as soon as the
write completes. You may set several bits in one write, and they act together.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - CACHE_CMD bit
     - Action
   * - [0] invalidate
     - Valid lines become invalid and lose their pins, and pending lines are dropped, including allocations still being looked up.
   * - [1] unpin
     - The pinned bits of valid and pending lines are cleared, and the lines stay as ordinary lines. The windows keep their settings, so lines allocated later inside an enabled window are pinned again. To stop pinning, clear the windows' enables first.
   * - [2] clear
     - The counters of all ports become 0. A count in the cycle of the clear is lost.

A read that the cache accepts after one of these writes is treated under the
new setting, and a read whose lookup overlaps the write may be treated under
the old one or the new one.

Counters
--------

Each port has three 32-bit counters that wrap from 2^32 - 1 to 0. A reset and
the clear command set them to 0.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Adds one for
   * - LOOKUPS
     - each line looked up, in hits and misses alike. Reads that are not looked up (enable clear, gradient reads) add nothing.
   * - HITS
     - each beat that the cache returns from its data memory, including beats of a hit found before the enable was cleared or the cache invalidated
   * - PIN_OVERFLOWS
     - each window line allocated unpinned because three ways of its set were already pinned

Take two moments at which port p has no read in flight, with no clear between
them. Over that interval

   memory beats at port p = beats of all row reads of port p - increase of HITS,

where the memory beats are the R beats that the memory returned at the port,
the beats of all row reads are ARLEN + 1 summed over the row reads that the
block made for its jobs at port p (see Row read ports), whether looked up or
not, and the increase of HITS is taken modulo 2^32. The counters are per port,
not per job, so the identity holds for one job only when jobs run one at a
time.

Coherence
---------

A read never returns data older than a write that completed before the block
made the read. For writes of the block itself this holds without help. For other
writers it holds once the cache has been invalidated after the write.

Writes of the block
~~~~~~~~~~~~~~~~~~~

In the training variant each cache snoops each burst of the write port (pooled
rows, table rows and Adagrad state words) when its B response arrives. The snoop
takes one line of the burst a cycle, so a burst of n lines takes n cycles. It
makes the valid lines of the burst invalid and drops its pending lines,
including allocations still being looked up. A line of a miss that has already
gone to the port, and whose lookup reaches the line only after the snoop, is
allocated as dropped or not allocated, because the memory may have served the
read before the write. The block acts on the response, in
the hazard table and for job completion, only when all caches have finished
their snoops. A read that the block makes after that cannot hit data from before
the write, and a fill that was in flight at the snoop still reaches its read,
which was made before the write completed, but is not kept. The snoop runs
whether the cache is enabled or not.

The snoop waits for the write response, not the AW transfer, because distinct
rows share lines. The Adagrad state words of 16 rows share a line, and so do
small rows at small strides. A read of another row can fill the line from
memory after the AW has left and before the write lands, and only a snoop at
the response removes those old bytes.

Other writers
~~~~~~~~~~~~~

The cache does not see writes of the processor or of other AXI managers. After
such a write to lines that a later job reads, invalidate the caches before that
job reads them, in one of these ways:

* Set the invalidate-before-start bit in the job's descriptor. The job waits
  until the jobs admitted before it have finished, the caches of all ports are
  then invalidated, and the job starts. This orders the invalidation with the
  ring, so you can write the table, then the descriptor, and ring the doorbell.
  The bit orders the job in the same way in a build without a cache or with the
  cache disabled. Whether a job that ends with a descriptor error invalidates is
  not specified, because it reads nothing and an invalidation changes no result.
* Write the invalidate bit of CACHE_CMD, or clear CACHE_CTRL enable and set it
  again, after the write has completed and before you submit the job.

Backward jobs
~~~~~~~~~~~~~

Backward jobs read table rows and Adagrad state words through port 0's cache,
and their writes are snooped like any other. The hazard table lets an update
read a row only after the previous update of the same row has had its write
responses, and those responses are acted on only after the snoop. The read
therefore misses and reads the row and state from memory, as written by the
previous update. A forward job that reads pooled rows or table rows that an
earlier job of the training variant wrote sees the written data, provided that
it starts after the writer has finished, as required under Concurrent requests.

Results
-------

The cache does not change data or raise errors, and the beats of a hit always
carry OKAY. Each pooled row, completion record and table image is the same with
the cache absent, disabled, cold, warm or pinned, under any memory timing, so
you compute expected outputs without regard to the cache. The cache shows only
in which reads reach the row ports and when, in RREADY and BREADY, in the
counters and in the time that a job takes.

A line whose read failed is not kept, so a line that the memory fails on each
read fails each read of the block, as in a build without a cache. A line that
was kept before the memory began to fail it is returned from the cache without
an error.

Errors
======

Forward errors
--------------

An error at bag f stops the job. The block emits bags 0 to f - 1 exactly and
nothing after them, and the record gives bags emitted = f, error bag = f and the
error position. Bag f is the lowest bag that holds an error, and within it the
error with the lowest position decides the status and the position. Where two
errors fall on one index position, one of them is a read error on its index or
weight, and the status is 0x05.

.. list-table::
   :header-rows: 1
   :widths: 38 10 14 38

   * - Event
     - Status
     - Error bag f
     - Error position
   * - offsets[b + 1] < offsets[b]
     - 0x02
     - b
     - 0
   * - offsets[b + 1] - offsets[b] above 2^24
     - 0x03
     - b
     - 0
   * - SLVERR or DECERR on an offsets beat, whose first entry of this job is offsets[k]
     - 0x05
     - max(k - 1, 0)
     - 0
   * - out-of-range index, abort policy
     - 0x04
     - bag of the index
     - its position
   * - SLVERR or DECERR on an index or weight beat
     - 0x05
     - bag of the first position whose index or weight lies in the beat
     - that position
   * - SLVERR or DECERR on any beat of a row read
     - 0x05
     - bag of the index
     - its position
   * - software abort
     - 0x06
     - the first bag not yet started, depends on timing
     - 0
   * - SLVERR or DECERR on a pooled-row write (training)
     - 0x07
     - the lowest bag whose write failed
     - 0

An offset error at bag f means that bag f itself reads no index. Errors in bags
after f are never reported. The block may still read offsets, indices, weights
and rows of bags after f, and it completes every read it has issued before it
writes the record. A memory error applies to every read of the failing
beat, so an index whose row is read twice fails both times, whether or not the
block has a cache.

An out-of-range index under the zero policy is not an error. The job completes
with status 0x00, the bag's beats carry the zeroed flag and the record's zeroed
bit is set.

After a pooled-row write error the block starts no further pooled row, collects
the responses of the writes it has issued and completes the job. The error takes
effect at the B transfer of the failing row's last write response, and with
AWREADY high no further row of the job has its first AW transfer more than 4
cycles after it. In a build with a cache the 4 cycles count from the end of the
snoop of that burst, which covers one 64-byte line a cycle from 2 cycles after
the B transfer, or from the cycle after the previous burst's snoop if that is
later (5 + L cycles for a burst of L lines). A row whose first burst was issued
before the error still sends its second burst (see Training write port). Rows of
bags after f may have been written.

Backward errors
---------------

A backward job stops at an index position p, and the record gives the bag and
position of p. A job without an error gives bags emitted = B. After a stop
under the abort policy, an offset error or a software abort, bags emitted is
the bag of p. After a read or write error it is not specified.

* An out-of-range index under the abort policy (0x04) is found in batch order
  before any update of it starts. Every update before p is applied and none at
  or after p, so the table and state images are exact.
* An offset error (0x02, 0x03 or a read error on an offsets beat) at bag f
  stops the job at position 0 of bag f, with the bag as in Forward errors.
  Every update of bags 0 to f - 1 is applied and none after.
* A software abort (0x06) stops the job at the first position p that has not
  yet entered the hazard table. Every update before p is applied and none at or
  after p. When every position had already entered, the job completes with its
  own outcome.
* A read error (0x05) on the index, weight, gradient, row or state read of p, or
  a write error (0x07) on its row or state write, stops the index stream. The
  block issues nothing new apart from the gradient reads below, collects the
  responses of the reads and writes it has issued and then completes. Updates
  of other positions that were already issued may have been applied, updates
  that waited behind a busy row are dropped without their reads, and the rows
  and state words that the batch names are not specified. Rows that the batch
  does not name are unchanged. If several accesses fail, p is the earliest of
  them in batch order. Because a dropped update makes no access, p can lie
  after a position whose read would have failed. A row read that was issued
  before the stop may end without its write.

  A read error halts the job 2 cycles after the failing response at row port 0
  (the R handshake with SLVERR or DECERR), without waiting for earlier reads to
  be answered. A write error takes effect at the B transfer of the failing row's
  or state word's last write response, and in a build with a cache at the end of
  the snoop of that burst, timed as for pooled rows under Forward errors. It
  halts the job 5 cycles later. No row or state write is requested after the
  halt, and with AWREADY high no row or state write of the job has its AW
  transfer more than 6 cycles after the halt, apart from the second burst of a
  row whose first burst was already issued. That is 8 cycles after a failing
  read response and 11 cycles after a write error takes effect (12 + L cycles
  after the B transfer of a burst of L lines in a build with a cache, when no
  earlier snoop is still running). A row of several beats whose write had
  started before the halt still sends its remaining beats. Every beat that
  holds bytes of the failed read beat, and every later beat of that row, is
  sent with WSTRB all zero, and where the row's elements straddle beat
  boundaries so is the beat just before the failed one. No byte of a failed
  read, and no byte computed from one, is therefore ever written. No row or
  state read is requested after the halt, but a read that was requested before
  it can wait for space in row port 0's reorder buffer and reach the port
  later, with no fixed bound. Gradient reads for bags whose updates had entered
  the hazard table may still be issued after a stop (see Backward reads). A
  gradient read error belongs to the first position of its bag that updates.

Ring errors
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Effect
   * - SLVERR or DECERR on a descriptor read
     - The ring halts with status 0x05 and the slot as descriptor index in its error registers, and enable reads 0. No job and no record result, and DESC_HEAD has moved past the slot.
   * - SLVERR or DECERR on a completion write
     - The ring halts with status 0x07 and the job's descriptor index in its error registers, and enable reads 0. The record is lost and CPL_TAIL does not advance.

After a ring error the ring's other jobs in flight complete normally and their
records are written from CPL_TAIL on.

Software abort
--------------

Each job of the ring in flight at an abort completes either with its own
outcome, when every bag had already started, or with status 0x06 at a bag f,
which can be 0. Bags 0 to f - 1 are then emitted exactly and nothing after.
An error in a bag below f takes precedence under the rule above, and so does
an error in bag f at a position that had started before the abort. A job with
B = 0 completes with its own outcome or with 0x06 at bag 0, and a job with a
descriptor error completes with 0x01.

Concurrent requests
===================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - DESC_TAIL write during a descriptor fetch
     - The fetch in progress completes. The new tail is used for the next fetch, and no write to DESC_TAIL is lost.
   * - Jobs of several rings
     - The interleaving of rings is free. The stream carries whole jobs in admission order, every ring's jobs complete in its descriptor order and TUSER names the ring.
   * - Backward updates to one row
     - They apply in batch order, each on the result of the one before.
   * - Forward and backward jobs on one table
     - A backward job starts after every earlier job has finished, and no later job starts before the backward job has finished, so every job sees the table as left by the jobs admitted before it. A job has finished when its completion record can be written (see Normal operation), and the record itself may still be pending when the next job starts.
   * - Two forward jobs of the training variant, where one reads what the other writes
     - The order is free. Wait for the writer's completion record before you submit the reader.
   * - Pooled rows that share bytes, within one job (output stride below the row size) or across jobs
     - The order is free, and every shared byte holds the value written by one of the rows.
   * - A full completion queue
     - The ring admits no job until you advance CPL_HEAD, and the other rings go on.
   * - An abort during a job
     - See Software abort above.
   * - Abort and enable written together
     - The abort wins, and the ring halts.
   * - Enable written in the cycle in which the ring halts on a ring error
     - The error wins, and the ring halts.
   * - Enable written while aborted jobs are still in flight
     - Halted clears and fetching resumes. The aborted jobs still complete with their abort outcome, and jobs fetched afterwards run normally.
   * - Clearing enable during a descriptor fetch
     - The fetched job runs, and no further fetch starts.
   * - IRQ_STATUS write in the cycle in which the block sets the same bit
     - The bit is set.
   * - CPL_HEAD write in the cycle in which the block writes a record
     - Both take effect.
   * - Base or size write while the ring is enabled or busy
     - Ignored.

In a build with a cache, these requests can meet on one line of a port's cache.
None of these outcomes changes a result (see Results under Hot-row cache).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet on one line
     - Outcome
   * - A read of a line whose fill is in flight
     - The line is pending, so the read misses and goes to the port without allocating. Reads looked up after the owner's OKAY beat has made the line valid hit. A read of two lines whose first line is filled and whose second is still pending misses, and it reads both lines from memory again.
   * - Two misses of one line, however close together
     - The line is allocated once, by the first of them that may allocate, and only that read's beat fills it. The other read is forwarded to the port, and its beat only reaches that read.
   * - A hit waiting for its data read, and a miss that needs a way of the same set
     - The way that the hit will read is not replaced until the hit has read it, so the hit returns the data that the line held when the hit was found. The miss takes another way or allocates nothing.
   * - A snoop and a fill of a line of the written burst, allocated or still being looked up
     - The line is dropped. The fill is delivered to its read but not kept, and the line becomes invalid.
   * - A snoop and a hit on a line of the written burst
     - A hit found before the snoop has finished may return the data from before the write, because its read was made before the write completed. A read made after the block has acted on the write response cannot hit data from before the write.
   * - Invalidate, or clearing the enable, in mid-traffic
     - Hits already found return the data they found. Fills in flight reach their reads and are not kept.
   * - Unpin in mid-traffic
     - A line allocated in a lookup that overlaps the unpin may keep its pin. Other pinned lines, valid or pending, become ordinary lines.
   * - A pin window written while its lines are in flight
     - Lines already allocated keep the pin they were given, and the change applies to lines allocated after the write. A line whose lookup overlaps the write may be pinned under the old or the new window.
   * - SLVERR or DECERR on the owner's beat of a pending line
     - The beat reaches its read, which fails as a read error, and the line becomes invalid. Other reads of the line in flight get their own beats from memory.
   * - SLVERR or DECERR on another read's beat of a pending line
     - The beat reaches its read, which fails as a read error, and the line is unchanged. The owner's OKAY beat still fills it.
   * - Invalidate before start, a CACHE_CMD invalidate and clearing the enable in one cycle
     - One invalidation results.
   * - Reset in mid-traffic
     - The caches are emptied as described under Clock and reset, and their reads in flight are abandoned with the rest of the block's transfers.

Performance
===========

The default inference build is specified to meet these targets, and the README
gives the measured figures. With FP16 rows of dimension 64, uniform random
indices, bags of 1 to 160 indices and a fixed memory latency
of 400 cycles, at least 90% of the read-port beat slots carry data in steady
state. A job of 2,048 bags of 1 to 40 indices plus one bag of 65,536 indices at
C = 256 finishes within 1.2 x (row beats / 4) + 2,000 cycles. An idle engine
delivers the first output beat of a one-row bag of dimension 64 with FP32
output at most 40 cycles after it accepts the row's last beat.

The 128-bit index port moves 16 bytes a cycle. With 64-bit indices and FP32
weights every row needs 12 bytes, so the port limits the row rate to 1.33 a
cycle, which is 67% of the beat slots of the workload above. The 90% figure
therefore holds for 32-bit indices without weights, and with 64-bit indices and
weights the index port itself carries data in at least 90% of its beat slots.

At small chunk sizes the bound is the number of chunks in flight. At C = 16 in
the workload above, each row port keeps 255 of its 256 reads in flight for 523
cycles each (the 400-cycle memory latency plus the wait for in-order delivery),
and the chunk window holds 252 of its 256 entries for 1,917 cycles each, as
reported by ``target_beat_slots`` in ``make test``. These two resources bound
the row ports to 94% of their beat slots. In builds where
one port feeds each reducer, a reducer slot group is released to the next chunk
as soon as the gather has taken the last index of the chunk that holds it. A
later chunk of the same group then reaches the reducer behind it in issue
order, and up to two chunks hold one group at a time. In a build of two
reducers and four ports, two ports feed each reducer, so a group is held until
the reducer drains its chunk.

An FP8 row of dimension 64 is 64 bytes, one beat, so four row ports can deliver
256 elements a cycle. The eight 16-lane reducers of the default build take 128,
so with FP8 rows the reducers bound the job at half the row ports' beat slots,
a row every 4 cycles a reducer (32 rows every 16 cycles over eight reducers at
D = 64). ``target1_e4m3`` in ``make test`` measures the target 1 workload with
E4M3 rows against that bound.

The hot-row cache saves memory bandwidth and latency on rows that jobs read
again while their lines are held, because a hit issues no memory read and its
data arrives without a memory round trip. It does not raise a port's delivery
rate, which stays one beat a cycle, because hit beats and memory beats share
the path into the block. The targets above are specified with the cache
disabled, and also with the cache enabled on tables large enough that fewer
than 1% of reads hit. On a hot workload a job is to take no more cycles with
the cache than without it.

Ordering inside the block
=========================

The rules below are not visible at the ports one by one, but together they make
the results above independent of timing. The ordering models described in
*Ordering models* check them at small sizes, and each of the
counterexamples that led to a rule is repeated by a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - Test that repeats its counterexample
   * - A chunk's admission record reaches the merge unit no later than the
       fetch of its indices starts, so a drain never meets a window entry that
       merge has not recorded.
     - drain_before_admission
   * - A chunk of a stopped job is cancelled only after the index unit has
       reported its first index block present.
     - skip_before_fetch
   * - The splitter takes an error stop in the cycle it is raised, so a stop can
       never reach a later job that reuses the job slot.
     - stop_after_completion
   * - A cancelled chunk frees its first index block at once, never behind a
       fetch that waits for free blocks.
     - skip_release_deadlock
   * - In the update unit, an index whose hazard entry is released in the cycle
       it is looked up waits one cycle, so it cannot park behind a freed entry.
     - same_row_release
   * - A reducer slot group is released before its chunk drains only where one
       port feeds each reducer. Where two ports feed a reducer, rows of a later
       chunk of the group could arrive before the earlier chunk is finished
       and mix with its rows.
     - build_range on the two_reducers build

The models leave out the ports, so the last rule is checked in simulation
instead. The reducer asserts that every line for a slot that is accumulating a
chunk carries that chunk's window index (``a_slot_one_chunk``).
