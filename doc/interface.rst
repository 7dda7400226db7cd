Interface
=========

Uelen-LDPC is driven through descriptor rings in system memory. Software
programs the rings and the completion ring through an AXI4-Lite register
file, writes 64-byte descriptors, and advances each ring's producer index.
The block fetches descriptors over its data master, moves LLRs, payload,
coded bits and reports over the same master and HARQ soft bits over the
HARQ master, and writes one 32-byte completion record per job. Everything
runs on one clock, ``clk``.

The C header ``include/uln_regs.h`` holds every offset and field of this
chapter. The testbench builds descriptors and parses records through it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, and the ARESETn of all three AXI interfaces
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - AXI4-Lite register access (AW, W, B, AR, R with ``prot`` ignored)
   * - ``m_axi_data_*``
     - master
     - 48-bit address, 512-bit data, 4-bit ID
     - descriptors, LLRs, CSI, payload, coded bits, reports, completions
   * - ``m_axi_harq_*``
     - master
     - 48-bit address, 512-bit data, 4-bit ID
     - HARQ soft buffer
   * - ``irq``
     - out
     - 1
     - level interrupt

Each AXI4 master has the full AW, W, B, AR and R channels with ``id``,
``addr``, ``len``, ``size``, ``burst``, ``cache``, ``prot``, ``data``,
``strb``, ``last``, ``resp``, ``valid`` and ``ready``. Lock, QoS, region and
user signals are not present.

Top-level parameters:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``
     - 384
     - lanes per decoder core (lifting sizes above ``LANES`` are refused)
   * - ``JOB_SLOTS``
     - 8
     - jobs in flight, 1 to 8
   * - ``ENCODER_EN``
     - 1
     - encoder and rate matcher present
   * - ``HARQ_EN``
     - 1
     - HARQ combiner present
   * - ``RETRY_EN``
     - 1
     - second decoding attempt present

AXI master rules
----------------

Every burst is INCR with 64-byte beats (``size`` = 6), at most 64 beats,
with a 64-byte aligned address, and never crosses a 4 KB boundary.
``cache`` is 4'b0011 and ``prot`` is 3'b000. A transfer that starts or ends
inside a 64-byte word is widened to whole words. Read bytes outside the
transfer are discarded, and write bytes outside it have their strobes low.
Up to 32 bursts per direction are outstanding on each master. Every client
has its own ID, so data and responses of one client return in order, and
responses of different IDs may interleave in any order.

.. list-table::
   :header-rows: 1

   * - Master
     - ID
     - Client
   * - data
     - 0
     - descriptor fetch (read)
   * - data
     - 1
     - LLR input (read)
   * - data
     - 2
     - CSI input (read)
   * - data
     - 3
     - encoder payload input (read)
   * - data
     - 4
     - decoded payload output (write)
   * - data
     - 5
     - encoder coded-bit output (write)
   * - data
     - 6
     - per-block reports (write)
   * - data
     - 7
     - completion records (write)
   * - HARQ
     - 0
     - soft-buffer read
   * - HARQ
     - 1
     - soft-buffer write

A read burst is issued only when the client has buffer room for all of it,
so R is never held back by the block for longer than the client's own
pipeline. A write burst is issued only when all its data is buffered.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low every
register, queue, job slot and pipeline returns to its reset state, RAM
contents become undefined, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low,
every ``valid`` output of both masters is low, and ``irq`` is low. In the
first cycle with ``rst_n`` high the register file accepts accesses and
returns reset values. No job state survives a reset, and nothing the block
does depends on memory contents from before a job is fetched.

The AXI4-Lite ready and valid outputs, the ``arvalid``, ``rready``,
``awvalid``, ``wvalid`` and ``bready`` outputs of both masters, and ``irq``
are gated by ``rst_n`` without a register between, so they are low from the
first reset cycle. ``irq`` can pulse for less than a cycle when ``rst_n``
falls in the cycle in which the interrupt state rises. ``rst_n`` must
therefore be driven by the last flop of a reset synchronizer clocked by
``clk``, with at most 200 ps from that flop's clock edge to the ``rst_n``
port at the slow corner. ``syn/constraint.sdc`` times the port with that
input delay.

Because a burst cut short by reset cannot be completed, ``rst_n`` is also
the ARESETn of the three AXI interfaces, and the integrator must reset the
attached interconnect ports with it. A planned reset is preceded by a
quiesce (below) so no transaction is outstanding when it comes.

Registers
---------

Registers are 32 bits wide at word-aligned offsets. Byte strobes are
honoured on writes. Bits outside the fields listed for a register are
reserved. They read as zero and writes to them are ignored. Write-only
registers read as zero. Reads of undefined offsets return zero and writes
to them are ignored, both with an OKAY response. Read-only fields ignore
writes.

A write arrives in the cycle in which the later of its AW and W handshakes
completes, and a read arrives in the cycle of its AR handshake. Accesses are
served one at a time in order of arrival, and a write and a read that arrive
in the same cycle are served write first. A read therefore returns the state
after every write that arrived in or before its own arrival cycle, and the
state before any later one. This holds for every register the write changes,
not only the one written. A W1C bit reads cleared unless it was set again,
ABORT_STATUS and PENDING_ABORT show the outcome of an ABORT write,
HARQ_INV_STATUS and HARQ_INV_ENTRY show a HARQ_INV_CLEAR, and CONS, SEQ and
PENDING_ABORT show a ring restart. Three fields follow their sources one cycle
later: STATUS, IRQ_STATUS.ERROR, and IRQ_STATUS.COMPLETION where a COAL_COUNT
or COAL_TIMER write moves a trigger. A read that arrives in the write's
arrival cycle or the next one can return their value from before the write,
and a read issued after the write response has been received sees them
updated. ``irq`` follows IRQ_STATUS and IRQ_ENABLE one cycle later.

An error bit of GLOBAL_ERROR
or of a ring's STATUS that is set in the same cycle as a write of 1 clears
it stays set, so no error is lost.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - VERSION
     - RO
     - 0x00010000
     - major [31:16], minor [15:0]
   * - 0x0004
     - CAPABILITY
     - RO
     - build
     - LANES [9:0], ENCODER [12], HARQ [13], RETRY [14], COMPAND [15], JOB_SLOTS [19:16], decoder cores instantiated [23:20]. ENCODER, HARQ and RETRY read 1 when the build includes the encoder, the HARQ combiner or the retry (``ENCODER_EN``, ``HARQ_EN``, ``RETRY_EN``). COMPAND reads 1 when the build includes the HARQ combiner (``HARQ_EN``), which then supports every soft-buffer format of HARQ_FORMAT. The default build reads 0x0028F180.
   * - 0x0008
     - CONTROL
     - RW
     - 0
     - ENABLE [0], QUIESCE [1]
   * - 0x000C
     - STATUS
     - RO
     - 0x1
     - IDLE [0], QUIESCED [1]
   * - 0x0010
     - GLOBAL_ERROR
     - W1C
     - 0
     - completion write error [0], invalid-process table full [1], queue fetch error [15:8]
   * - 0x0014
     - ARB_MODE
     - RW
     - 0
     - strict [7:0], one bit per queue, 0 for weighted
   * - 0x0018
     - ARB_WEIGHT_LO
     - RW
     - 0x01010101
     - weights of queues 0 to 3, one byte each
   * - 0x001C
     - ARB_WEIGHT_HI
     - RW
     - 0x01010101
     - weights of queues 4 to 7
   * - 0x0020
     - OFFSET_BG1
     - RW
     - 0x00000302
     - default offset [4:0], retry offset [12:8] for BG1
   * - 0x0024
     - OFFSET_BG2
     - RW
     - 0x00000203
     - the same for BG2
   * - 0x0030
     - ABORT
     - WO
     - 
     - queue [2:0], sequence number [31:16]
   * - 0x0034
     - ABORT_STATUS
     - RO
     - 0
     - outcome of the last abort [1:0]: 0 none, 1 killed, 2 pending, 3 refused
   * - 0x0040
     - IRQ_STATUS
     - W1C
     - 0
     - COMPLETION [0], ERROR [1], HARQ_INV_FULL [2]
   * - 0x0044
     - IRQ_ENABLE
     - RW
     - 0
     - same bits
   * - 0x0048
     - COAL_COUNT
     - RW
     - 1
     - completion count threshold [15:0], where 0 disables the count trigger
   * - 0x004C
     - COAL_TIMER
     - RW
     - 0
     - timer threshold in cycles [31:0], where 0 disables the timer trigger
   * - 0x0050
     - IRQ_PENDING
     - RO
     - 0
     - completions not yet acknowledged [15:0]
   * - 0x0060
     - HARQ_BASE_LO
     - RW
     - 0
     - soft-buffer base address [31:6], with bits [5:0] reading as zero
   * - 0x0064
     - HARQ_BASE_HI
     - RW
     - 0
     - base address [47:32] in [15:0]
   * - 0x0068
     - HARQ_STRIDE
     - RW
     - 0
     - bytes per HARQ process [31:6], with bits [5:0] reading as zero
   * - 0x006C
     - HARQ_INV_STATUS
     - RO
     - 0
     - entries in use [3:0], FULL [8]
   * - 0x0070
     - HARQ_INV_CLEAR
     - WO
     - 
     - process number [15:0] to remove from the invalid-process table
   * - 0x0074
     - HARQ_FORMAT
     - RW
     - 0
     - FORMAT [1:0]: 0 for 8-bit linear soft values, 1 for 6-bit companded codes, 2 for 4-bit companded codes. A write with FORMAT 3 is ignored and the register keeps its value.
   * - 0x0080 + 4 i
     - HARQ_INV_ENTRY i (i < 8)
     - RO
     - 0
     - process number [15:0], VALID [31]
   * - 0x00A0 + 4 i
     - PENDING_ABORT i (i < 4)
     - RO
     - 0
     - queue [2:0], VALID [15], sequence number [31:16]
   * - 0x0100 + 0x20 q
     - RING q BASE_LO
     - RW
     - 0
     - ring base address [31:6], with bits [5:0] reading as zero
   * - + 0x04
     - RING q BASE_HI
     - RW
     - 0
     - base address [47:32] in [15:0]
   * - + 0x08
     - RING q SIZE
     - RW
     - 0
     - descriptors in the ring [15:0], 2 or more
   * - + 0x0C
     - RING q PROD
     - RW
     - 0
     - producer index [15:0], written by software
   * - + 0x10
     - RING q CONS
     - RO
     - 0
     - consumer index [15:0]
   * - + 0x14
     - RING q CTRL
     - RW
     - 0
     - ENABLE [0]
   * - + 0x18
     - RING q STATUS
     - W1C
     - 0
     - FETCH_ERROR [0]
   * - + 0x1C
     - RING q SEQ
     - RO
     - 0
     - sequence number of the next descriptor to be consumed [15:0]
   * - 0x0200
     - CPL_BASE_LO
     - RW
     - 0
     - completion ring base [31:5], with bits [4:0] reading as zero
   * - 0x0204
     - CPL_BASE_HI
     - RW
     - 0
     - base address [47:32] in [15:0]
   * - 0x0208
     - CPL_SIZE
     - RW
     - 0
     - records in the ring [15:0], 2 or more
   * - 0x020C
     - CPL_PROD
     - RO
     - 0
     - producer index [15:0], advanced by the block
   * - 0x0210
     - CPL_CONS
     - RW
     - 0
     - consumer index [15:0], written by software
   * - 0x0214
     - CPL_CTRL
     - RW
     - 0
     - ENABLE [0]

A decode job reads OFFSET_BG1 and OFFSET_BG2 once, at its dispatch, and all
its blocks and their retries use the offsets read then. A write to either
register applies to the jobs dispatched after it. A job dispatched in the
cycle in which the write takes effect still uses the old value.

HARQ_BASE_LO, HARQ_BASE_HI and HARQ_STRIDE are read again for every block,
when its soft-buffer transfers start, and HARQ_STRIDE also once at dispatch
for the C S check. Software must therefore change them only while no HARQ
job is pending or in a slot, for example under QUIESCE with every slot
empty. A write while a HARQ job runs moves its later blocks.

HARQ_FORMAT is read once per job, at dispatch, in the same step that reads
HARQ_STRIDE for the C S check, and every block of the job uses the format
read then. Software changes it under the same rule as HARQ_STRIDE, while no
HARQ job is pending or in a slot. The soft buffers stay in the format they
were written in, so after a change software starts every HARQ process again
with a first transmission. A write made while a HARQ job is pending or in a
slot may apply to that job or not, and either value can be used. Nothing
detects a combining job whose soft buffer was written in another format.
Such a job decodes from misplaced values, writes them back and completes
with an ordinary status.

The header names the register ``ULN_REG_HARQ_FORMAT``, its field
``ULN_HARQ_FORMAT_MASK`` and its values ``ULN_HARQ_FORMAT_8BIT``,
``ULN_HARQ_FORMAT_6BIT`` and ``ULN_HARQ_FORMAT_4BIT``. The CAPABILITY bit is
``ULN_CAP_COMPAND``.

Descriptor rings
----------------

Ring q holds SIZE descriptors of 64 bytes at BASE + 64 i. It is empty when
PROD equals CONS and full when PROD + 1 equals CONS modulo SIZE. Software
writes descriptor PROD and then advances PROD. Setting CTRL.ENABLE from 0 to
1 sets CONS and SEQ to zero and empties the ring's pending aborts. PROD
keeps its value, so software sets PROD to zero while the ring is disabled.
GLOBAL_ERROR bits 15 to 8 show the rings' FETCH_ERROR bits, and writing 1
to either register clears the bit. Fetches in flight on a ring that is
disabled or gets a fetch error are dropped, and their slots are released.

While the ring is enabled, software moves PROD only forward, by at most the
free entries, and always to a value below SIZE. A write of the value PROD
already holds changes nothing. Moving it backwards, to SIZE
or above, or past the full point is undefined, because the block fetches
while its own fetch position differs from PROD and can then read consumed
entries again or run round the ring without end. A descriptor whose read has
been issued is copied into its slot whatever PROD is written later, so PROD
cannot withdraw a posted descriptor. Software withdraws one with an abort, or
by disabling the ring, after which PROD may take any value below SIZE.
BASE_LO, BASE_HI and SIZE are written only while the ring's CTRL.ENABLE is
clear, and a write while it is set is undefined. Nothing else needs to be
waited for, because every fetch of the ring has its address by the time the
write that clears CTRL.ENABLE has its response.

Clearing a ring's CTRL.ENABLE stops its fetches. Descriptor reads of the ring
that were granted in or before the cycle in which the write takes effect are
still issued and completed on the bus, but their data is dropped, their slots
are released and CONS and SEQ do not move over them. Such a read can reach the
data master after the write's response. A read that is still in flight when
the ring is enabled again is dropped as well, and the ring fetches again only
once every such read has returned. Jobs of the ring already in slots run on
and complete. The ring's pending aborts stay in PENDING_ABORT at their
positions, and take up entries of the table, until CTRL.ENABLE goes from 0 to
1. An abort written while the ring is disabled is refused unless its job is in
a slot, also when its sequence number is pending.

Clearing CONTROL.ENABLE stops the fetches of every ring, as setting QUIESCE
does, and drops nothing. Descriptor reads granted in or before the cycle in
which the write takes effect are copied into their slots, CONS and SEQ move
over them, and every job in a slot runs to completion. Such a read can also
reach the data master after the write's response.

A restart (CTRL.ENABLE from 0 to 1) is allowed while jobs of the ring are
still in slots. They run on, each completes once, and its record carries the
RING_INDEX and SEQ it was fetched with. SEQ starts again from zero, so a job
fetched after the restart can carry the same QUEUE, RING_INDEX and SEQ as one
fetched before it, and only TAG then tells their records apart. A descriptor
is fetched again only if software leaves PROD over it across the restart.
An abort of a sequence number that two jobs in slots share is undefined,
because it can kill both. Software that aborts jobs therefore restarts a ring
only when it has taken a completion record for each of the SEQ jobs fetched
since the ring was last enabled. SEQ no longer moves once the write that
clears CTRL.ENABLE has its response. STATUS.QUIESCED set also shows that no
job of any ring is in a slot.

The block fetches from a ring while CONTROL.ENABLE and the ring's ENABLE are
set, QUIESCE is clear, the ring's FETCH_ERROR is clear, the ring is not
empty and a job slot is free. It reads one descriptor per fetch. When the
descriptor has been copied into a job slot, CONS and SEQ advance by one
(CONS modulo SIZE, SEQ modulo 65,536), and software may reuse the ring
entry. The sequence number of a job is the value SEQ had when it was
consumed, so software can compute it as the number of descriptors it has
posted to that ring since enabling it.

Arbitration. Queues with their ARB_MODE bit set are strict and ranked by
number, queue 0 highest. A strict queue with a descriptor waiting is always
taken before any weighted queue. Weighted queues share what is left by
weighted round robin counted in descriptors. The pointer stays on a queue
for up to its weight in consecutive fetches (a weight of 0 counts as 1) and
then moves to the next weighted queue in ascending order that has a
descriptor waiting. Only weighted grants count toward a queue's run, and the
count carries across a change of ARB_WEIGHT. After reset the pointer is on
queue 0 with a run of zero grants.

ARB_MODE may be written at any time and applies to the grants after the
write takes effect. The pointer and the count of its run are kept across the
write. A queue whose bit is set leaves the rotation at once. If the pointer is
on it, the next weighted grant goes to the next weighted queue after it in
ascending order that has a descriptor waiting, and starts a new run there. A
queue whose bit is cleared joins the rotation at its number. If the pointer is
still on it, because no weighted grant was made while it was strict, it
continues its run from the count it had.

Descriptor
----------

.. list-table::
   :header-rows: 1

   * - Bytes
     - Word
     - Field
   * - 0 to 3
     - 0
     - OPCODE [3:0] (1 decode, 2 encode), BG2 [4], RV [7:6], QM [11:8], LAYERS-1 [13:12], EARLY_TERM [16], RETRY [17], CSI [18], HARQ [19], HARQ_FIRST [20], REPORT [21], OFFSET_OVERRIDE [22], RETRY_OFFSET_OVERRIDE [23], LBRM [24]
   * - 4 to 7
     - 1
     - TAG, returned in the completion
   * - 8 to 11
     - 2
     - TBS, payload size A in bits
   * - 12 to 15
     - 3
     - G, coded bits of the job over all its blocks
   * - 16 to 19
     - 4
     - MAX_ITER [5:0], OFFSET [12:8], RETRY_OFFSET [20:16]
   * - 20 to 23
     - 5
     - SCALE [11:0], HARQ_PID [31:16]
   * - 24 to 27
     - 6
     - TBS_LBRM, reference size for limited-buffer rate matching
   * - 28 to 31
     - 7
     - reserved
   * - 32 to 39
     - 8, 9
     - IN_ADDR: LLR buffer (decode) or payload (encode)
   * - 40 to 47
     - 10, 11
     - OUT_ADDR: payload (decode) or coded bits (encode)
   * - 48 to 55
     - 12, 13
     - CSI_ADDR: CSI buffer in CSI mode
   * - 56 to 63
     - 14, 15
     - REPORT_ADDR: per-block report words when REPORT is set

Reserved fields and address bits 63 to 48 are ignored. Every address may
have any byte alignment.

A buffer, descriptor ring, completion ring or soft buffer may cross any
4 GB line. Software must place each of them so that its last byte lies below
2^48, including HARQ_BASE + p HARQ_STRIDE + C S for every process p in use,
because the masters carry 48 address bits and an access past the top of that
space is not specified.

Memory layouts of a decode job:

* LLR buffer: G bytes, one signed LLR per coded bit in transmission order,
  the blocks one after another.
* CSI buffer: G / Qm bytes, one per modulation symbol.
* Payload: A / 8 bytes, payload bit i in byte floor(i / 8), bit 7 - (i mod 8).
* Reports: one 32-bit little-endian word per block, block r at
  REPORT_ADDR + 4 r.
* HARQ soft buffer of process p: HARQ_BASE + p HARQ_STRIDE, with block r at
  offset r S in the layout of Soft buffer below. A combining job reads these
  bytes with its own Ncb, Zc, S and format, whatever job wrote them, and
  nothing checks that the earlier transmission had the same block parameters
  or the same format.

Memory layouts of an encode job:

* Payload: A / 8 bytes at IN_ADDR, laid out as for a decode job.
* Coded bits: ceil(G / 8) bytes at OUT_ADDR, coded bit i in byte
  floor(i / 8), bit 7 - (i mod 8). The E_r bits of block r follow those of
  the earlier blocks without padding, and the unused low bits of the last
  byte are written as zero. No byte outside the buffer is written.

Within a block, coded bit k Qm + j is the codeword bit at the position
that LLR k Qm + j of a decode job with the same parameters maps to (see
de-interleaving and de-selection in the numerics chapter). A finished
encode job completes with status OK, BLOCKS equal to C and the decode
fields of the record zero.

Report word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - iterations used by the attempt that produced the output
   * - 8
     - syndrome flag
   * - 9
     - block CRC passed
   * - 10
     - output comes from the retry attempt

Soft buffer
-----------

A block of the soft buffer holds the Ncb positions of its circular buffer,
each as a W-bit value in the format that the job read from HARQ_FORMAT at
dispatch. The numerics chapter defines the values and codes.

.. list-table::
   :header-rows: 1

   * - FORMAT
     - Stored per position
     - W
     - Bytes of a full column, B(Zc)
   * - 0
     - 8-bit soft value
     - 8
     - Zc
   * - 1
     - 6-bit companded code
     - 6
     - ceil(6 Zc / 8)
   * - 2
     - 4-bit companded code
     - 4
     - ceil(4 Zc / 8)

The positions are stored column by column in circular-buffer order. Column
j holds positions j Zc to j Zc + L_j - 1, so column 0 is codeword column 2,
where the circular buffer starts. With n_col = ceil(Ncb / Zc) columns, every
column but the last holds L_j = Zc positions and the last holds
Ncb - (n_col - 1) Zc. A column of L positions takes B(L) = ceil(W L / 8)
bytes of its own, which no other column shares, and column j starts at byte
j B(Zc) of the block. The bytes of a column are read as one little-endian bit
string, bit 0 of byte 0 first, and position k of the column holds bits W k to
W k + W - 1, with the LSB of its value at the lower bit. The bits above W L in
the last byte of a column are written as zero and ignored on read.

A block holds D = (n_col - 1) B(Zc) + B(L) bytes, with L the length of its
last column, and S is D rounded up to a multiple of 64. Every block of a job
has the same S, and bytes D to S - 1 of a block are neither read nor
written. In format 0 every column is Zc bytes, D equals Ncb and byte i holds
position i, which is the layout of release 1.0.

Example: Zc 7 and Ncb 25 in format 1 give n_col = 4, B(7) = 6 and B(4) = 3,
so D = 21 and S = 64.

.. list-table::
   :header-rows: 1

   * - Column j
     - Codeword column
     - Positions
     - Bytes of the block
     - Bits used
   * - 0
     - 2
     - 0 to 6
     - 0 to 5
     - 42 of 48
   * - 1
     - 3
     - 7 to 13
     - 6 to 11
     - 42 of 48
   * - 2
     - 4
     - 14 to 20
     - 12 to 17
     - 42 of 48
   * - 3
     - 5
     - 21 to 24
     - 18 to 20
     - 24 of 24

Position 1 takes bits 6 and 7 of byte 0 as its two low bits and bits 0 to 3
of byte 1 as its four high bits. Bits 2 to 7 of bytes 5, 11 and 17 are zero.

Validation
----------

A fetched descriptor is checked in this order, and the first failing check
decides the completion status. Such a job transfers no data.

1. OPCODE is neither 1 nor 2: descriptor error.
2. It asks for a feature left out of the build (encode without the encoder,
   HARQ without the combiner, RETRY without retry): unsupported.
3. Descriptor error when any of these holds:

   * TBS is 0, not a multiple of 8, or gives more than 152 blocks.
   * QM is not 1, 2, 4, 6 or 8.
   * MAX_ITER is 0.
   * G is 0 or not a multiple of QM (LAYERS-1 + 1).
   * G / (QM (LAYERS-1 + 1)) is below C, which would give a block E_r = 0.
   * Some E_r is 2^20 or more.
   * Zc is above ``LANES``.
   * LBRM is set with TBS_LBRM 0.
   * Ncb is K - 2 Zc or less.
   * HARQ is set and C S exceeds HARQ_STRIDE, with S formed under Soft
     buffer for the format read at dispatch.

Ncb can only fall to K - 2 Zc or below through LBRM. The rule keeps the
whole filler range, which ends at circular-buffer position K - 2 Zc, inside
the buffer, so at least one parity position follows it. Encode jobs are
checked by the same rules and get the same block parameters as decode jobs.
The feature check and the C S check read the HARQ and RETRY bits of an
encode job as they read a decode job's. An encode job is otherwise no HARQ
job.

Completion ring
---------------

The completion ring holds CPL_SIZE records of 32 bytes at CPL_BASE + 32 i.
When a job has finished and every one of its data and HARQ writes has its
response, the block writes the record at CPL_PROD, waits for the record's
write response, and then advances CPL_PROD and updates the interrupt state.
A completion that finds the ring full (CPL_PROD + 1 equal to CPL_CONS
modulo CPL_SIZE) or CPL_CTRL.ENABLE clear waits. Jobs may complete in any
order, and each record names its queue, ring index and sequence number.

Records can be in flight together. A record is issued at the position after
the last issued one while earlier records still wait for their responses,
and the full check counts the issued records, so an unread record is never
overwritten. CPL_PROD and IRQ_PENDING move over a record once it and every
record before it have an OKAY response. After an error response on a record,
the records issued behind it are written but never published, and their
jobs are lost with the failed one until reset.

CPL_CTRL.ENABLE gates only the issue of records. Records issued before it is
cleared are written and published as usual, including one issued in the cycle
in which the write takes effect. Setting it from 0 to 1 resets nothing.
CPL_PROD, CPL_CONS and the issue position keep their values, so the next
record goes to the position after the last one issued. Only a reset returns
CPL_PROD to zero.

CPL_BASE_LO, CPL_BASE_HI and CPL_SIZE are written only while no record can be
issued and none is in flight. Software gets there by setting QUIESCE, waiting
for STATUS.QUIESCED and STATUS.IDLE, which show every slot empty and every
record answered, and clearing CPL_CTRL.ENABLE. The next record then goes to
the new CPL_BASE + 32 CPL_PROD, so the new CPL_SIZE must be above CPL_PROD and
CPL_CONS. A write at any other time is undefined.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - TAG
   * - 1
     - QUEUE [2:0], STATUS [15:8], RING_INDEX [31:16]
   * - 2
     - SEQ [15:0], BLOCKS [23:16], BLOCKS_FAILED [31:24]
   * - 3
     - TB_CRC_OK [0], HARQ_INVALID [1], RETRY_USED [2], ITER_MAX [15:8]
   * - 4
     - ITER_TOTAL
   * - 5
     - CYCLES from the descriptor fetch request to the commit point
   * - 6, 7
     - zero

For a job that did not decode (descriptor error, unsupported, HARQ invalid,
aborted, bus error) BLOCKS_FAILED, TB_CRC_OK, ITER_MAX and ITER_TOTAL are
zero. BLOCKS is C for a job that was dispatched and passed the OPCODE and
feature checks and the TBS check, and 0 otherwise, so also for a job that
completes without dispatch (aborted before it was fetched, killed while
waiting for its process, HARQ invalid).

.. list-table::
   :header-rows: 1

   * - Code
     - Status
   * - 0x00
     - OK, TB CRC passed
   * - 0x01
     - decoded with the TB CRC failing, payload and reports written
   * - 0x10
     - descriptor error
   * - 0x11
     - unsupported feature
   * - 0x20
     - bus error on one of the job's bursts
   * - 0x21
     - aborted
   * - 0x30
     - HARQ process invalid

Interrupt
---------

IRQ_PENDING counts completion records written and not yet acknowledged.
IRQ_STATUS.COMPLETION is set when IRQ_PENDING reaches COAL_COUNT (count
trigger enabled), or when the oldest unacknowledged completion has waited
COAL_TIMER cycles (timer trigger enabled). Writing 1 to IRQ_STATUS.COMPLETION
clears it, clears IRQ_PENDING and restarts the timer with the next
completion. The count trigger fires while IRQ_PENDING is at or above
COAL_COUNT, the timer runs from the write response of the oldest
unacknowledged record, a record written in the same cycle as the
acknowledgement counts after it, and IRQ_PENDING stops at 0xFFFF.

The wait of the oldest unacknowledged completion is counted from its record's
write response whatever COAL_TIMER holds, also while the timer trigger is off,
and stops at 2^32 - 1 cycles. A COAL_TIMER write is compared with the wait
already counted. A new value at or below it sets COMPLETION in the cycle after
the write takes effect, and a higher one moves the interrupt to the cycle in
which the wait reaches it. In the same way a COAL_COUNT write at or below
IRQ_PENDING sets COMPLETION in the cycle after it takes effect.
IRQ_STATUS.ERROR is set while GLOBAL_ERROR or any ring's FETCH_ERROR is set
and cannot be cleared in IRQ_STATUS. ``irq`` is the OR of the IRQ_STATUS
bits that are enabled in IRQ_ENABLE.

Abort
-----

A write to ABORT names a queue and a sequence number. The AXI-Lite write
response is returned only after the outcome is in ABORT_STATUS:

* killed: the job is in a slot and its completion write has not been
  issued. It completes with status aborted, unless an error response killed
  it before the abort, in which case it keeps status bus error (see Kill and
  errors). ABORT_STATUS reads killed in both cases.
* pending: the job has been posted (its sequence number lies between SEQ
  and SEQ plus the ring's fill level) but not fetched, and the pending-abort
  table has a free entry. When the descriptor is fetched the entry is
  consumed and the job completes as aborted without transferring data.
  The entry takes the lowest free PENDING_ABORT position and keeps it until
  it is consumed or its ring's CTRL.ENABLE goes from 0 to 1. A freed position
  reads 0.
* refused: the job's completion write has been issued, it was consumed and
  is in no slot, it has not been posted, or the table is full.

An abort of a ring that is disabled is refused unless the job is in a slot.
An abort of a sequence number that is already pending answers pending and
takes no new entry. When an abort and an error response for the same job
meet, the first cause decides the status, and an abort in the same cycle as
the error wins. For a read burst the error response is its last beat. The
outcome is decided in three cycles.

The completion write's issue (the record's request to the data mover) is
the single commit point, so a job never gets two records, and a sequence
number is never reused while the job it named can still be aborted. The ring
holds at most 65,535 entries, and a ring restarted with jobs in slots is the
exception given in Descriptor rings.

HARQ ownership
--------------

A HARQ job is a decode job with HARQ set that passes the feature check (check
2 under Validation), so the build has the combiner and, when RETRY is set,
the retry. It holds its HARQ process from dispatch until its completion record
is issued.
The record is issued only after every data and HARQ write of the job has its
response, so the process is held until every HARQ write the job was to issue
has its response.

A job whose process is held is copied into a slot but not dispatched. While it
waits, its ring takes no part in fetch arbitration, and descriptors of that
ring already being fetched wait behind it in ring order. Jobs of other rings
are dispatched past it. The job holding the process has been dispatched
already, or was aborted before it was fetched and completes without dispatch,
so waiting jobs can never keep it from completing. Two waiting jobs on one
process are dispatched one at a time in the order they were copied into
slots.

The invalid-process table has 8 entries. A HARQ job whose completion status is
aborted or bus error enters its process, whether the kill came before or after
its first HARQ write and whether or not it is a first transmission, because
the buffer may still hold an older transport block. This includes a job
aborted before it was fetched and a job killed while waiting for its process.
A job aborted before it was fetched holds its process from the copy of its
descriptor into a slot until its record is issued, as a dispatched job does,
so a later job on that process is checked against the table only after the
entry has been made, even while the aborted job's record has to wait. When
it is copied while another job holds its process, it completes, and enters
its process, without waiting for the holder.
The record of such a job, and of a job completing as HARQ invalid, has
HARQ_INVALID set. A process already in the table is not entered twice. An
entry leaves the table when software writes its process number to
HARQ_INV_CLEAR, or when a first transmission (HARQ_FIRST set) on that process
completes with status OK or TB CRC failed. A first transmission's completion
does not remove its process while a job of that process copied after it has
completed aborted or bus error. A first transmission does not clear
the entry at dispatch, so a half-written buffer never becomes readable. A HARQ
job completing with descriptor error changes nothing, and its record has
HARQ_INVALID clear.

When a combining job (HARQ set, HARQ_FIRST clear) is next to be dispatched
from its ring and its process is not held, the table is checked. If the
process is in the table the job completes with status HARQ invalid, transfers
no data and is never dispatched. This check comes after the OPCODE and
feature checks (checks 1 and 2 under Validation) and before the descriptor
error checks of item 3, so BLOCKS in its record is 0. A first transmission on
such a process is dispatched normally.

A descriptor that fails the OPCODE or the feature check is no HARQ job,
whatever its HARQ bits, and does not touch the soft buffer. It does not wait
for its process and never holds it. It completes as descriptor error or
unsupported, or as aborted when an abort kills it in its slot or was pending
for it, and in each case its record has HARQ_INVALID clear, its process is not
entered in the table and its completion does not wait for a table entry. A
later job on the same process is therefore treated exactly as if this one had
never been posted.

When an entry is needed and the table is full, that job's completion waits
while other completions go ahead, and its record is issued once software has
cleared an entry. GLOBAL_ERROR bit 1 and IRQ_STATUS.HARQ_INV_FULL are set in
every cycle in which such a completion waits, so writing 1 clears them only
after the waiting record has been issued. A kill on a process that already has
an entry never waits.

Entries keep their HARQ_INV_ENTRY position. A cleared position reads 0, and
the lowest free position takes the next entry. A register clear and a new
entry for the same process that meet in one cycle leave the entry in the
table. A clear that meets the table update of a kill on a process already in
the table also leaves the process in the table, because the kill needs the
entry as much as a new one. All of this state returns to empty on reset.

Quiesce
-------

Setting CONTROL.QUIESCE stops descriptor fetch. Jobs in slots run to
completion. STATUS.QUIESCED is set when QUIESCE is set and no job is in a
slot, and STATUS.IDLE when no job is in a slot and no AXI transaction is
outstanding on either master. Clearing QUIESCE resumes fetching.

Kill and errors
---------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Response
   * - invalid descriptor field, Zc above ``LANES``
     - completion with descriptor error, no data transferred
   * - feature left out of the build
     - completion with unsupported status
   * - error response (SLVERR or DECERR) on any data or HARQ burst of a job
     - that job is killed and completes with bus error, and other jobs are unaffected
   * - error response on a descriptor fetch
     - the ring's FETCH_ERROR and the interrupt are set and the ring stops until FETCH_ERROR is cleared, and CONS does not advance
   * - error response on a completion write
     - GLOBAL_ERROR bit 0 is set, the interrupt is raised, CPL_PROD stays at the failed record, and no further completion is written until reset (clearing the bit does not restart them)
   * - abort
     - as above

A killed job is flushed through every stage in order. Bursts already issued
finish and their data is dropped, channel banks holding its blocks are
released undecoded, the HARQ pass over one of its blocks stops at a column
boundary, a core decoding one of its blocks stops at the next layer
boundary, and its payload, report and soft-buffer writes that have not been
issued are dropped. Writes already issued complete. Jobs behind it continue. When the
flush has passed every stage and every transaction of the job has its
response, the completion is written with status aborted, or bus error when an
error response caused the kill (an error response that arrives after an
abort keeps status aborted).

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a job's data writes and its completion record
     - the record is written after every data write of the job has its response
   * - a completion record and CPL_PROD and the interrupt
     - CPL_PROD and the interrupt move after the record's write response
   * - two jobs on one HARQ process
     - the later job is not dispatched until the earlier has every HARQ write response
   * - a ring entry and CONS
     - the entry is free for software once CONS has passed it
   * - blocks of one job decoded on two cores
     - payload, reports and the TB CRC follow block order
   * - an abort and the job's own completion
     - the abort kills only before the completion write is issued, and is refused afterwards
   * - an abort and the descriptor fetch of the same job
     - an abort decided before the copy into a slot is pending and consumed at the copy, and one decided after it kills the slot. An abort whose three decision cycles overlap the copy is pending or killed, never refused, and its job completes once with status aborted.
   * - an abort naming a sequence number that the ring has reused
     - impossible while fewer than 65,536 descriptors have been posted since the job's and the ring has not been restarted with the job in a slot, so the abort names one job
   * - a ring's CTRL.ENABLE from 0 to 1 and a job of the ring in a slot
     - the job completes once with the SEQ it was fetched with, and an abort of a number that two jobs in slots share is undefined
   * - clearing a ring's CTRL.ENABLE and a descriptor read of the ring in flight
     - the read completes on the bus, its data is dropped and its slot released, and CONS and SEQ do not move
   * - clearing CONTROL.ENABLE or setting QUIESCE and a descriptor read in flight
     - the descriptor is copied into its slot and its job completes
   * - clearing a ring's CTRL.ENABLE and its pending aborts
     - the entries stay until the ring's next 0 to 1 edge
   * - a PROD write and a descriptor read in flight
     - the descriptor is copied whatever PROD is written, and a PROD moved backwards or to SIZE or above is undefined
   * - a ring's BASE or SIZE, or CPL_BASE or CPL_SIZE, written while the ring is in use
     - undefined, software writes them under the conditions of Descriptor rings and Completion ring
   * - an ARB_MODE write and a weighted run
     - the pointer and its run are kept, and a queue made strict leaves the rotation at once
   * - a COAL_TIMER write and the wait of the oldest completion
     - the new value is compared with the wait counted since the record's write response, also if the timer trigger was off
   * - a HARQ_FORMAT write and a HARQ job pending or in a slot
     - either value may be used by that job, and software writes HARQ_FORMAT only while no HARQ job is pending or in a slot
   * - repeated LLRs for one circular-buffer position
     - added in window order, then stream order, saturating after each add
   * - a HARQ_INV_CLEAR write and a kill that enters the same process
     - a clear that arrives in or before the killed job's commit point leaves the entry, and one that arrives later removes it. With no other write waiting on the data master, the commit point is 5 cycles before the record raises AWVALID.
   * - a write of 1 to IRQ_STATUS.COMPLETION and a record's write response
     - an acknowledgement that arrives 2 cycles after the record's B handshake or earlier counts the record after it, and one that arrives 3 or more cycles after counts it before
   * - a write of 1 to FETCH_ERROR (a ring's STATUS or GLOBAL_ERROR) and the error response of the ring's descriptor fetch
     - a write that arrives up to 5 cycles after the R handshake of the error response leaves the bit set, and one that arrives 6 or more cycles after it clears it
   * - a write of 1 to GLOBAL_ERROR bit 0 and the completion write error that sets it
     - the bit stays set
   * - a write of 1 to GLOBAL_ERROR bit 1 or IRQ_STATUS.HARQ_INV_FULL and the issue of the record that waits for an entry
     - the record waits in every cycle before its issue, so a write that takes effect before the issue leaves the bit set. The issue cycle is not a waiting cycle, and a write that takes effect in it or later clears the bit.
   * - a CPL_CONS write and the full check of a record's issue
     - free. The check may see CPL_CONS from before or after the write, and either way no record is issued over one that software has not consumed, and none is lost or written twice.
   * - two aborts in one cycle and other register accesses
     - AXI-Lite accesses are served one at a time in order of arrival, writes before reads in the same cycle
   * - a register write and a read of any register
     - the read sees the state after every write that arrived in or before its own arrival cycle, with STATUS, IRQ_STATUS.ERROR and a COAL_COUNT or COAL_TIMER trigger one cycle later
   * - completions of different jobs
     - free, because records carry queue, ring index and sequence number
   * - fetches from different rings
     - by the arbitration rule above
