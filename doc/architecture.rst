Architecture
============

Uelen-LDPC decodes and encodes 5G NR LDPC transport blocks. Software places
descriptors in eight rings in system memory. The job front end fetches them
into job slots, holds each HARQ job until its process is free, and the
segmentation unit derives the code parameters. On decode, each code block is
loaded in order by the input path into a channel bank of one of the two
decoder cores, combined there with its soft buffer when the job uses HARQ,
and decoded. The concatenator writes the payload and the per-block reports in
block order. On encode, each block passes through the segmenter, the encoder
core and the rate matcher to the coded-bit output. The completion writer
closes each job with a record in the completion ring. The whole subsystem
runs on one clock with one synchronous reset.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Function
   * - Job front end
     - ``uln_job_fe``, ``uln_regs``, ``uln_ring_fetch``, ``uln_queue_arb``, ``uln_job_table``, ``uln_harq_lock``, ``uln_completion``, ``uln_irq_coalesce``
     - registers, descriptor rings, strict and weighted arbitration, job slots, HARQ process lock and invalid-process table, abort, kill, quiesce, completion ring, interrupt coalescing
   * - Data mover
     - ``uln_dma_master``, ``uln_dma_rd``, ``uln_dma_wr``, ``uln_dma_client_arb``
     - one instance per AXI4 master, bursts split at 4 KB and 64 beats, up to 32 outstanding per direction, realignment, error capture per job slot
   * - Segmentation
     - ``uln_seg_calc``
     - descriptor validation and the parameters of every block, with one sequential divider
   * - Decode sequencer
     - ``uln_dec_seq``
     - channel-bank allocation across the two cores, fill commands, core start, results in block order
   * - Input path
     - ``uln_input_path``, ``uln_llr_scale``, ``uln_rr_deinterleave``, ``uln_rr_deselect``, ``uln_rr_accum``
     - LLR scaling with CSI, de-interleaving, de-selection and repetition accumulation at 64 LLRs per cycle
   * - HARQ combiner
     - ``uln_harq_combine``, ``uln_harq_region``, ``uln_harq_reader``, ``uln_harq_pass``, ``uln_harq_expand``, ``uln_harq_compress``
     - soft-buffer read ahead of the fill, expansion of companded codes, saturating combine of each loaded bank column by column, compression and write-back
   * - Decoder core
     - ``uln_dec_core``, ``uln_chan_mem``, ``uln_qc_shifter``, ``uln_cnu_min``, ``uln_cnu_upd`` and the scheduler, termination and unload modules
     - two instances, each a layered offset min-sum over ``LANES`` lanes with hazard scoreboard, early termination, retry and CB CRC
   * - Concatenator
     - ``uln_cb_concat``, ``uln_crc``
     - payload packing at any alignment, TB CRC check, report words, job result
   * - Encode path
     - ``uln_enc_path``, ``uln_tb_segment``, ``uln_rm_setup``, ``uln_rm_select``, ``uln_rm_interleave``, ``uln_enc_pack``
     - payload read with TB CRC, segmentation with CB CRC and filler, bit selection, interleaving and coded-bit writes
   * - Encoder core
     - ``uln_enc_core``, ``uln_enc_bank``, ``uln_enc_steps``
     - QC encoding from a generated step program into a double-buffered column store

The code table ``uln_code_rom_pkg`` is the only generated RTL. Its generator
reads base graphs, lifting-size sets and shift coefficients from py3gpp and
chooses the layer order and the per-layer column orders with a cycle-level
simulation of the core pipeline. It also writes the step program of the
encoder core for both base graphs.

Decode flow
-----------

1. The ring fetch unit reads one descriptor into a free job slot. The job is
   dispatched to the segmentation unit once its HARQ process is free, and the
   segmentation unit validates it and emits one token per block and a
   job-end token.
2. The sequencer gives each block a free channel bank in one of the cores and
   sends a fill command with the block's LLR and CSI addresses. The command
   passes the HARQ combiner on its way to the input path, and for a
   combining block the combiner starts reading the soft buffer.
3. The input path scales 64 LLRs per cycle, cuts the block into windows of
   64 symbols, emits one run per stream per window, maps runs to circular
   buffer positions and accumulates them into the bank column by column.
4. For a HARQ job the combiner then passes over the loaded bank, adds the
   stored soft values, writes the result back to the soft buffer and reports
   the bank loaded to the sequencer. For other jobs the input path's report
   is passed on at once.
5. The core decodes the bank. The other bank of the core can be filled
   meanwhile.
6. The concatenator reads the results in block order, writes the payload
   and the reports, checks the TB CRC and reports the job to the completion
   writer when every write has its response.

Two decoder cores
-----------------

Both cores are fed by one input path and one HARQ combiner. The fill port
of the input path and the combine port of the combiner fan out to both
cores with a core select. A core acts only on accesses addressed to it and
returns zero read data otherwise, and the read data of the two cores is
ORed at the top level. In a channel bank the read and write ports are shared
by the input path, the combiner and the core, which never address the same
bank at the same time. The bound checker flags a clash, and the fill side
wins it.

Both cores are instances of one module. The core number is the ``core_id``
input, tied at the top, so the two instances differ only in a constant and
one core netlist serves both. A load-port write is registered inside the
core ahead of the bank write mux and reaches the RAM one cycle after the
port write. A load-port read of the column whose write lands in that cycle
returns the registered word, so the read-modify-write of the input path and
of the combiner sees the same data as with an immediate write. The checker
also refuses a landing write that meets a decoder read or the other load
port on the same bank.

The sequencer keeps the state of all four banks (free, filling, full,
decoding). A block goes to a core with both banks free if there is one,
otherwise to a core with one free bank, and ties are broken in turn. Each
core starts its loaded banks in load order. An order queue of eight entries
records the core of every block and every job end, so results leave for the
concatenator in block order whichever core finishes first.

Kill and flush
--------------

A kill (abort or bus error) never stops a stage. Reads always deliver the
requested number of bytes, so a partial block still closes. The HARQ
combiner stops its pass at the next column boundary, the sequencer releases
a killed job's filled banks without decoding, a core stops a killed block at
the next layer boundary, and the concatenator drops the job's results
without writing them. The job-end token reaches the concatenator after every
block of the job, and the completion follows once the data mover has no
transaction of the job outstanding.

An error response reaches the job table on ``slot_bus_error`` two cycles
after its handshake, which is the R handshake of the burst's last beat or the
B handshake, for every job client of both masters. An ABORT write raises
``abort_valid`` one cycle after it arrives, and the decision's three cycles
(``AB_MATCH``, ``AB_FILL``, ``AB_DECIDE``) follow, so the abort kills in the
fourth cycle after the arrival. A bus kill that lands on the slot while that
abort is being decided comes from an error response in or after the ABORT
write's arrival cycle. The table then clears the slot's bus-error flag in
``AB_DECIDE``, so the job completes as aborted, and the kill and the flush
are those of the bus kill.

Job front end
-------------

A job copied into a slot is dispatched when it is the oldest waiting job,
in copy order, that has no older waiting job of its own ring and whose HARQ
process is free. Jobs of other rings pass a job that waits, and a ring with
a job waiting for its process takes no part in fetch arbitration. The rules
that software sees are given under HARQ ownership in the interface chapter.

``uln_harq_lock`` keeps, for every slot, the set of other slots whose job
names the same HARQ process. The set is written once, when a job is copied
into its slot, so the dispatch check is a mask compare and never searches
the slots. Only HARQ jobs enter the sets. The lock tells them from the
OPCODE, HARQ and RETRY bits and the build options, so a job that the build
refuses as unsupported waits for no process, owns none and enters nothing in
the table. An owner bit per slot is set when a HARQ job is dispatched and
cleared one cycle after its completion record is committed. A second set
per slot, also written at the copy, names the slots that already held a job
of the same process, and a slot leaves it one cycle after its commit. A job
may be dispatched while no slot in its first set holds an owner bit and its
second set is empty. The second set keeps the jobs of one process in copy
order when the earlier one waits behind its own ring and a job of another
ring could otherwise pass it.

A job aborted while pending is never dispatched, so its owner bit is set at
the copy instead and cleared with the others. This bit also holds a job of
the process that was copied earlier and still waits, which the second set
does not cover. Such a job is checked against the table only after the
aborted job's entry has been made, and a combining job then completes HARQ
invalid. For a waiting job, the owner bits of dispatched jobs hold nothing
that the second set does not already hold (``formal_harq_lock_order``).

The invalid-process table has eight entries of a process number and a valid
bit. It is updated one cycle after a commit, in the same cycle as the owner
bit is cleared, so a combining job waiting on the process sees the new entry
before it can be dispatched. A killed HARQ job enters its process unless the
process is already present. A first transmission that decodes (status OK or
TB CRC failed) removes it, and so does a write to HARQ_INV_CLEAR. Each slot
also holds an in-table bit, set from the table when the job is copied and
kept in step with every later entry and removal, so the check at dispatch
reads one bit. A combining job with the bit set is not dispatched and
completes with HARQ-invalid status.

When a killed job needs an entry and the table is full, or another entry is
being written in the same cycle, its commit is held and other completions go
ahead. GLOBAL_ERROR bit 1 and IRQ_STATUS.HARQ_INV_FULL are set in every
cycle in which a held record is ready to be written.

Data mover
----------

Each master has one read engine and one write engine shared by its clients
through round-robin arbiters. A request is cut at 4 KB boundaries and at 64
beats into bursts with 64-byte aligned addresses. A read burst is issued only
when the client's buffer has room for the whole burst, which is reserved at
issue, so R is always accepted. Read data passes a byte rotator of one
stage so the first requested byte leaves in lane 0, and each read client
queues up to five realigned beats for its client. A write burst is issued only when
its data is in the client's buffer. At most 32 bursts per direction are
outstanding on each master.

.. list-table::
   :header-rows: 1

   * - Client buffer (data master)
     - Beats
     - Reason
   * - descriptor fetch
     - 64
     - one full burst, fetches are single beats
   * - LLR input
     - 320
     - about latency plus 72 beats sustains one beat per cycle at 200 cycles of memory latency
   * - CSI input
     - 192
     - one CSI byte per symbol, a fraction of the LLR rate
   * - encoder payload input
     - 64
     - one full burst, enough for a TB CRC that takes half a beat per cycle
   * - every write client
     - 128
     - sustains one beat per cycle

Kill is registered inside the data mover, so a burst granted in the cycle a
kill rises is still issued. Bursts of a killed slot that are not yet issued
are skipped. Reads deliver zero bytes with the error flag set, and writes
take their data and drop it. Descriptor fetches and completion records are never
skipped, because they belong to the front end rather than to a job.

Input path
----------

The input path takes one 64-LLR beat per cycle. The scaler multiplies each
LLR by the job's scale and, in CSI mode, the symbol's gain in two pipelined
multiply stages. The de-interleaver collects one window of 64 symbols (Qm
beats) and emits one run per stream. The de-selector keeps one cursor per
stream, set up before the block's data arrives with two sequential dividers,
and splits runs at column boundaries, the filler range and Ncb. The
accumulator reads, adds and writes one column per cycle. It forwards from
the two previous writes, so back-to-back pieces for one column are never
lost, and the first write of a column in a block starts from zero. A run that
crosses a column boundary, the filler start or Ncb costs one cycle more.

HARQ combiner
-------------

The combiner sits on the fill command path between the sequencer and the
input path, and has its own load port into the channel banks (the combine
port). It forwards each fill command to the input path at once while fewer
than four blocks are in flight, one per channel bank, and queues the block
for its own pass. Passes run one at a time in command order. The pass of a
block starts when the input path reports the bank loaded, so it overlaps
the fill of the next block.

``uln_harq_region`` forms the block's soft-buffer address, HARQ_BASE plus
p HARQ_STRIDE plus r S, with S taken from the block parameters
(``harq_block_bytes``). It uses shift and add, one bit of p and of r per
cycle, and the time is hidden behind the fill.

Format and block stride. ``uln_regs`` drives the register's value on its
``harq_format`` output, and ``uln_job_fe`` and ``uln_top`` route it to the
``harq_format`` input of ``uln_seg_calc``. The segmentation unit samples it
when it reads HARQ_STRIDE for the C S check of a dispatched job, forms S for
that format from Ncb and Zc with its sequential datapath, and places the
format and S in the parameters of every block of the job (``harq_format``
and ``harq_block_bytes``, both zero for a job without HARQ). No divide
operator is used. The combiner takes both from the block parameters alone,
so every block of a job uses the format sampled at its dispatch.

Read-ahead. For a combining block (HARQ set, HARQ_FIRST clear)
``uln_harq_reader`` issues one read per codeword column, from column 2 on.
A column of L positions is B(L) = ceil(W L / 8) bytes, B(Zc) for every column
but the last and B of the remainder of Ncb for the last, and column j is
read at the block's region plus j B(Zc). The reads start
as soon as the address is known, while the bank is still being filled. The
read client of the HARQ master buffers 256 beats (about 42 columns at
Zc 384) and issues a burst only when it has room for all of it, which keeps
the pass at one beat per cycle at 200 cycles of memory latency. The data
mover realigns each column, so its first byte arrives in byte lane 0, and
on write-back it places byte lane 0 at the column's address. Columns
therefore need no alignment in the soft buffer. The reader queues the number
of requests it issued for each block, and the pass takes response data as
its own until that count is reached.

Per-column pass. ``uln_harq_pass`` walks the block's columns in
circular-buffer order, from codeword column 2. A column is issued when its
stored bytes have all arrived (at once on a first transmission) and one of
two write-back column buffers is free. The issue reads the bank column
through the combine port. Lane k of the gathered column is taken by fixed
wiring from bits W k to W k + W - 1 for the block's format, and
``uln_harq_expand`` turns it into the 8-bit stored value h in a pipeline
stage of its own (h is 0 on a first transmission). Every lane then forms
``sat(h + x, 127)``, with x the bank value (0 when the fill did not write the
column), as in format 0. The 8-bit sum is written into the bank column, so
the core decodes the uncompressed value. ``uln_harq_compress`` turns the sum
into a code in a pipeline stage of its own, the codes are packed into the
write-back buffer by fixed wiring, and the column leaves as one write request
of B(L) bytes to the HARQ master. With one beat per cycle on each AXI
channel, a column takes about as many cycles as the 64-byte words its bytes
touch, six at Zc 384 in format 0.

The expansion and compression lanes are combinational modules of one lane
each, instantiated per lane, with the segment constants in one table of
``uln_harq_pkg``. In format 0 both pass the byte through unchanged. Format 3
never reaches them, because the register refuses it.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``format`` (both modules)
     - in
     - ``HARQ_FMT_W``
     - the block's format
   * - ``code`` (``uln_harq_expand``)
     - in
     - ``SOFT_W``
     - stored code, of which formats 1 and 2 use the W low bits and ignore the rest
   * - ``value`` (``uln_harq_expand``)
     - out
     - ``SOFT_W``, signed
     - expanded 8-bit value, -V(T) for the unused pattern
   * - ``value`` (``uln_harq_compress``)
     - in
     - ``SOFT_W``, signed
     - 8-bit combined value
   * - ``code`` (``uln_harq_compress``)
     - out
     - ``SOFT_W``
     - the W-bit code in the low bits, the high bits zero

Filler positions K' to K - 1 are written to the soft buffer as the top
positive code of the format (+127 in format 0) and to the bank as 0,
because every bank read forces them. In the last column the lanes past Ncb
are written to the bank as 0 and are not written to the soft buffer, and
in formats 1 and 2 the bits above W L of its last byte are written as zero.
The bound checker checks every write-back lane in the block's format. No
code may equal the unused pattern -2^(W-1), and in format 0 no byte may be
-128. A byte of 0x80 is correct 6-bit data (lane 0 at 0 and lane 1 at +2),
so a check on whole bytes would fail on it.

Report to the sequencer. After its last bank write the pass reports the bank
loaded, with the core and bank, in command order. The top column is the
higher of the fill's top column and the highest column holding a nonzero
stored value, judged on the expanded values. The written-column mask is the
fill's mask with every column the pass wrote added, so columns holding only
history reach the core. The bank is handed over before the write-back has
its responses. The job's completion waits for them, and the HARQ process
stays locked until then. A block of a job without HARQ gets no pass, and the
fill's report is passed on in order.

Kill and errors. A kill of the block's slot, or an error response on one of
its reads, stops the pass at the next column boundary. The error stops it at
once because the kill it causes arrives some cycles later through the front
end. Columns already issued complete in the bank. A write request already
presented to the data mover gets all its beats, and write requests not yet
presented are dropped. The reader issues no further request for a killed
slot. Before taking the next block the pass discards the read data still due
for this one, then reports the bank, which the sequencer releases undecoded.
An error response on a write-back kills the job through the data mover's
per-slot error capture like any other burst.

Encode path
-----------

Encode jobs leave the segmentation unit on a token stream of their own and
pass through one in-order pipeline. The payload read of a job is issued when
its first block token arrives. The payload beats pass the TB CRC, half a beat
per cycle, and the CRC bytes are placed after the last payload byte. The
segmenter reads the resulting B-bit TB stream through a two-beat window.

The segmenter cuts each block from the window in 64-bit chunks: the block's
share of the TB stream (K' - 24 bits, or B when C is 1), then the CB CRC, then
zero filler up to K. The CB CRC runs over the same chunks shifted so that the
block's last payload bit ends a chunk. Leading zeros leave a zero CRC register
unchanged, so the result is exact, and the chunk that holds the CRC waits
about eight cycles for it. Chunks are cut into pieces of at most Zc bits and
assembled into Zc-bit columns, which go to the encoder core one per cycle at
most.

While a block is encoded, ``uln_rm_setup`` prepares its selection with one
sequential divider: E_r / Qm symbols per stream, the length of the circular
buffer without filler, and the start column and lane of each stream. The
selection keeps one cursor per stream and works in windows of 64 symbols. For
each stream in turn it reads one codeword column per cycle and takes the bits
up to the end of the column, the filler start or Ncb, whichever comes first.
The interleaver then forms the window's Qm runs into symbols, and the packer
appends the window's bits to the job's stream at any bit offset, so blocks
follow each other without padding. The writer requests four beats at a time,
and only once all four are queued, so an issued request is never short of
data when its job is killed.

A killed job issues no further reads. Its remaining block tokens are dropped
before segmentation, its payload beats are discarded at its job-end token,
coded blocks already in the core are released unread, and write groups not
yet requested are dropped. After an error response on the payload read the
job's write groups are dropped in the same way. The job result waits for the
done pulse of every write the job issued.

The selection looks at ``cw_valid`` again in the second cycle after a
``cw_release``, so the core must by then present the next coded block or
hold ``cw_valid`` low.

Encoder core
------------

``uln_enc_core`` encodes one block at a time in a column store,
``uln_enc_bank``, of two buffers. Each buffer is a 1R1W RAM of 68 columns of
``LANES`` bits and holds one block, its information columns as loaded and
its parity columns once encoded. A buffer goes from empty through filling,
full, encoding and coded back to empty, and the buffers are used in turn, so
one can be loaded while the other is encoded or read.

Load side. The segmenter writes the kb information columns (22 for BG1, 10
for BG2), one per cycle at most, with the filler bits already zero and
``load_last`` on the last column. ``load_ready`` is high while the current
buffer is empty or filling. The block parameters and the job slot are taken
with the first column.

Step program. The encoder runs a step program from the code table, 319 steps
for BG1 and 173 for BG2, one step per cycle. A step names one edge of the
base graph and carries two flags, rotated back by the odd shift and last of
its job. The last step of a job also names the parity column to write.
There is one job per parity column. The first job adds the information part of the four core
rows into the first core parity column, each circulant rotated back by the
odd shift. The odd shift is the shift of column kb that occurs an odd number
of times in the core rows, and the generator checks that it lies in the same
row at every lifting size. The next three jobs form the other core parity
columns from core rows 0 to 2, and each extension row forms its own parity
column. No separate solver for the double diagonal is needed.

Shift reduction. The raw coefficient of each edge for the block's
lifting-size set is reduced modulo Zc in the program pipeline. With Zc equal
to a times 2 to the j, the coefficient is split at bit j and the upper part
is reduced modulo a by eight restoring-subtraction stages. With the table
look-ups the pipeline is eleven stages deep before the column read. A setup
step ahead of the program reduces the odd shift, and each rotated-back step
uses its own reduced shift minus the odd shift, modulo Zc.

Accumulation. Each step reads one column of the buffer being encoded and
rotates it through ``uln_qc_shifter``, the decoder's shifter instantiated
one bit wide with two stages. The rotated column is XORed into a
``LANES``-bit accumulator, which starts from zero at the first step of each
job. At the last step of a job the sum is written to the job's parity
column in the same buffer.

Parity read gap. Later jobs read the core parity columns written by earlier
ones. A parity column can be read back four cycles after the read of its
job's last step (RAM read, two shifter stages, accumulate and write),
because a read in the cycle of the write returns the old word. The generator places every
read of a parity column at least ``ENC_PARITY_READ_GAP`` (4) steps after the
last step of the job that writes it, and stops with an error when the
program does not meet that. ``uln_enc_core`` fails elaboration when the gap
is below its own path, the shifter stages plus two. The core therefore has
no scoreboard and never stalls on a hazard. A deeper shifter needs a larger
gap in the generator.

Reader side. When the final step has been written the buffer is coded and
``cw_valid`` is raised with the block's parameters and slot. The rate
matcher reads columns with ``cw_rd_en`` and ``cw_rd_col``, the data arriving
two cycles later, and frees the buffer with ``cw_release``.

Decoder core
------------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
     - Ports
   * - channel banks
     - 2 banks of 68 columns of ``LANES`` x 8 bits
     - 1R1W each
   * - APP
     - 68 columns of ``LANES`` x 9 bits, stored rotated
     - 1R1W
   * - check-message minima
     - one word per layer: min1', min2' and index per lane
     - 1R1W
   * - check-message signs
     - one word per edge, 316 for BG1
     - 1R1W
   * - Q buffer
     - 32 addressed slots of ``LANES`` x 10 bits (Q and the read-time hard decision)
     - 1R1W
   * - latched layer results
     - 4 entries
     - registers
   * - result buffer
     - 22 columns of ``LANES`` bits
     - 1R1W

The scheduler issues one column per cycle in the layer's read order from the
code table. A column is read from the channel bank until its first write in
the attempt, and from the APP memory after that, so the APP memory is never
cleared. The shifter rotates by the difference between the layer's shift and
the column's stored rotation, held in a per-column register. Raw shift
coefficients are reduced modulo Zc in the read pipeline, one edge per
cycle. With Zc written as a times 2 to the j, the coefficient is split at
bit j and its upper part is reduced modulo a by restoring subtraction, one
multiple of a per stage. The scheduler's read queue keeps only what this
pipeline works out (the shift difference, the rotation and the fill
bounds, each as wide as the largest lifting size that fits ``LANES``), and
the column, rank, write index and layer are looked up again from the edge
at the queue output. The minimum search
subtracts the old check message, which reads as zero in the first sweep of
each attempt, writes Q and the read-time hard decision into a Q buffer slot,
and tracks min1, min2, the index and the sign parity with the offset applied
inside the search. When the layer's last column has been absorbed, its result
joins the latched-result queue.

The drain takes each layer's columns from the Q buffer in the layer's write
order through the update stage and writes the APP and sign stores through one
in-order write port. A scoreboard bit per column is set at read and cleared
at write. A read of a column whose bit is set stalls unless the write happens
in the same cycle, when the written value is forwarded to the shifter input.
The APP, sign and check-message memories are read for the waiting candidate
in every cycle, whether it issues or not, so their read enables and
addresses come from the candidate registers and not from the issue decision.
The read stage uses the data only after an issue.

The termination unit forms, per drained layer, the parity of the written hard
decisions and whether any of them changed against the read-time hard decision
in the Q buffer, and keeps the counter of consecutive good layers. The stop
decision for a layer takes effect before the next layer writes. The
registered stop gates the write port and squashes the issue in the same
cycle. The issue's scoreboard and write forwarding take the update ahead of
that gate, which keeps the stop off the path to the read enables, and the
flush clears what the blocked writes left in the scoreboard. After a stop,
the rest of an open layer is read without effect and dropped, so the
scoreboard, the Q buffer and the result queue are empty when the unload
starts. The unload reads the information columns through the shifter with the
inverse rotation into the result buffer and checks the CB CRC on the way. A
block whose CRC fails is decoded again from the unchanged channel bank with
the retry offset when retry is enabled.

``uln_core_top`` is the core with flat ports, the block that ``make synth``
and ``make pnr`` take alone and that the gate-level tests drive. Its block
parameters (``start_params``) are the ``uln_blk_params_t`` of ``uln_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Rule
   * - ``clk``, ``rst_n``
     - in
     - one clock, synchronous reset
   * - ``start_valid``, ``start_ready``
     - in, out
     - a block starts in a cycle with both high, with ``start_bank``,
       ``start_slot``, ``start_params``, ``start_top_col`` and
       ``start_written`` of that cycle
   * - ``bank_release``, ``bank_release_id``
     - out
     - a one-cycle pulse for each started block, when its channel bank may be
       filled again
   * - ``res_valid``, ``res_slot``, ``res_block``, ``res_status``
     - out
     - held until a cycle with ``res_done`` high
   * - ``res_done``
     - in
     - takes the result in a cycle with ``res_valid`` high
   * - ``res_rd_en``, ``res_rd_col``, ``res_rd_data``
     - in, in, out
     - ``res_rd_data`` holds the hard decisions of that information column in
       the next cycle. Bits at filler positions (K' to K - 1) are undefined.
   * - ``kill``
     - in
     - one level per slot. A block of a killed slot stops at the next layer
       boundary and returns with the dropped flag of ``res_status``.
   * - ``fill_*``, ``comb_*``
     - in, out
     - channel-bank load ports of the input path and the HARQ combiner. A
       write is taken at the edge. Read data follows one cycle after a read
       with the port's core select (``fill_core``, ``comb_core``) set, and is
       zero otherwise.

Synthesis and layout
--------------------

``make synth``, ``make synth-core``, ``make synth-top-rest`` and
``make pnr`` share ``syn/config.mk`` and ``syn/constraint.sdc``: ASAP7 and one
clock of 2,222 ps (450 MHz). Every port is timed against a register in the
SoC whose clock comes through a tree as deep as the block's own, and each
side of a port gets 40 percent of the period, with a minimum delay of
5 percent (111 ps). The delays are given against the clock pin of one of the
block's own registers, as described under Hold below. ``rst_n`` has a
budget of its own, set by the reset-to-output paths through the AXI-Lite
ready and valid outputs.
Synthesis is timed at the slow corner.

The two-core build synthesized flat (``make synth-flat``) does not fit a
24 GB machine, so ``make synth`` synthesizes the core (``uln_core_top``) and the top with both
cores as black boxes on their own, at ``SYN_LANES`` lanes (384 by default).
Both cores are one module with the core number as a tied input, so one core
netlist stands for both. Synthesis leaves every net unbuffered, and a net
into tens of RAM macro pins then shows about a nanosecond that the flow
removes at floorplan and placement. Both netlists are therefore buffered by
``repair_design -pre_placement`` (fanout, slew and capacitance, no wire load
and no sizing for timing), the top after ``buffer_ports`` as the flow does at
placement, and OpenSTA links the two buffered netlists into ``uln_top`` with
no black box left and times every path, including those across the core
ports. ``rst_n`` is timed like every other input, with the reset input
delay, into registers, macro pins and outputs. Its paths run through the
buffers that ``buffer_ports`` and ``repair_design`` place on its net and
through the handshake logic that it gates, and no timing exception is set
on them. The report gives the worst ``rst_n`` slack to a register data pin
and to a macro input pin in a section of its own, with each path in full.
``make synth`` passes only when the linked setup section and both reset
figures show no negative slack. A missing figure or one that is not a
number fails it. Where ``rst_n`` reaches no macro pin, the macro figure
reads none and the others are judged alone.
``make synth-link`` repeats the buffering and link on the
netlists named by ``SYN_CORE_NETLIST`` and ``SYN_REST_NETLIST``.
``make synth-core`` times one core at ``SYN_CORE_LANES`` lanes as
synthesized and after the same buffering, and the second figure and its
reset section decide whether it passes. ``make synth-top-rest`` is judged
the same way on its netlist as synthesized, where the ``rst_n`` port still
drives its loads unbuffered (371 at 13 lanes), so its reset figure is
pessimistic.
The procedures
shared by the reports are in ``syn/report_procs.tcl``.

Every macro write enable and address of the APP and sign memories comes
straight from a flop. ``uln_ram_1r1w`` with ``WR_REG`` set takes the write
enable and address a cycle ahead of the data and holds them in flops (the
enable and the row selects reset). The core presents them from the update
stage's next valid and tag and the termination unit's next stop value, so
the write lands in the same cycle as it would without the registers. ``uln_ram_1rw`` is a single-port RAM. A
read (``en`` high, ``we`` low) returns the addressed word after the next edge,
and ``rd_data`` keeps its value during a write and while ``en`` is low. The
channel bank is read every cycle for the entry queued behind the
candidate, with its enable in a flop of its own, and the bank output register
takes the word only when that entry becomes the candidate (``rd_take``), so
the issue decision does not reach the bank pins. The bank address and enable
pass through the select between the fill, combine and decoder reads in
``uln_chan_mem``.

The output register and the RAM read register are not reset. A decoder read
taken in the cycle before a reset still loads the output register in the
reset cycle, so after a one-cycle reset the decoder word changes in the
first cycle with ``rst_n`` high, and the checker's hold rule (``a_rd_hold``)
skips that cycle. The issue uses the word only in the cycle after it issues
a candidate that reads the channel bank. Its candidate and read stage are
reset, so the first word used after a reset comes from a read taken since.
``a_chan_word_fresh`` in ``uln_core_issue_chk`` checks this at the issue, and
``c_reset_chan_read`` in ``uln_core_cover`` counts a one-cycle reset with a
decoder read in flight. The fill and combine ports return zero unless the
core took a read of that port at the edge before with ``rst_n`` high
(``a_fill_rd_idle``, ``a_comb_rd_idle``), so no word read before a reset
leaves through them.

Layout
~~~~~~

``make pnr`` places and routes one decoder core through the flat-port
wrapper ``uln_core_top`` at ``PNR_LANES`` lanes, 13 by default. Thirteen is
the smallest lane count at which the per-edge sign RAM and the Q RAM hold
more than 4,096 bits and are mapped to register-file macros. At 8 lanes
both stay flip-flops and the core is larger, so the smallest core that
keeps every RAM in a macro is placed. The flow runs on four threads
(``PNR_THREADS``) under a 20 GB virtual memory cap, with timing-driven
global placement off. The timing repairs after placement, after the clock
tree and after global routing run as the flow sets them, on both corners.
Hold is repaired to a margin of 10 ps (``PNR_HOLD_MARGIN``) at the clock
tree and at global routing, because no repair follows detailed routing and
the routed wires move hold slack by a few picoseconds.

After the flow, ``syn/report_pnr.tcl`` reads the final database with the
flow's extracted parasitics and propagated clocks and writes ``uln_pnr.rpt``
into the flow's reports folder. Its sections are listed below. Every path
named in the slack section is also written in full to the report's log
(``uln_pnr_report_6_final.log`` beside the flow's logs).

.. list-table::
   :header-rows: 1

   * - Section
     - Contents
   * - ``slack per corner (ps)``
     - at WC and at BC, for setup and for hold: worst slack, total negative
       slack, number of endpoints with negative slack, and the start and end
       of the path to the endpoint with the worst slack over all path groups.
       Also the worst setup and hold paths ending at an output port and the
       worst hold path starting at an input port other than ``clk``
   * - ``placement``
     - instances and unplaced instances
   * - ``routing``
     - signal nets with two or more terminals, and those without a routed
       wire (the first ten by name)
   * - ``reset tree``
     - sinks of the ``rst_n`` port that are not buffers, and the nets,
       buffers and largest fanout of its buffer tree
   * - ``hold buffers per unit``
     - hold buffers counted at the unit they feed (see Hold below)
   * - ``flow stages``
     - time and peak resident memory of synthesis (``1_*``), floorplan
       (``2_*``), placement (``3_*``), clock tree (``4_*``), global routing
       (``5_1_*``), detailed routing (``5_2_*``) and the rest, summed from the
       last line of each stage log. A log that is missing, still running or
       without those figures is named, and the total is then marked partial

``scripts/pnr_check.py`` applies the pass criteria below to the report. A
missing report, a missing section or a line the script cannot parse fails
the target, and so does a report that contradicts itself: a worst path
whose slack is not the worst slack, a port path below it, or a count of
negative endpoints that disagrees with the worst and total slack. A slack
printed as -0.0 counts as negative. The stage figures are printed and are
no criterion. ``make pnr-report`` and ``make pnr-check`` repeat the two
steps on an existing run. With ``PNR_STAGE=4_cts`` the report reads the
database after the clock tree with placement estimates of the wires and
writes ``uln_pnr_4_cts.rpt``, and the script then checks slack, placement
and the reset tree only, because size, router violations and routing exist
only in the final database.

.. list-table::
   :header-rows: 1

   * - Criterion
     - Read from
   * - every signal net with two or more terminals has a routed wire
     - final database (``uln_pnr.rpt``)
   * - no router DRC violation
     - ``5_2_route.json`` and ``5_route_drc.rpt``
   * - no unplaced instance
     - final database
   * - worst setup and hold slack at least zero and no negative total, at the WC and at the BC corner
     - final database
   * - the ``rst_n`` port feeds buffers only, and no net of its buffer tree drives more than 64 loads
     - final database

The gate-level test ``dv/gate/tb_core_gate.sv`` runs in Icarus on the
routed netlist (``make pnr-gate``) or the synthesized one
(``make pnr-gate-synth``) with the platform's RVT cell models, ``empty.v``
and the RAM macro models in ``syn/models``. The flip-flop models start at
X. ``rst_n`` is held low for one clock, and ``start_ready``,
``bank_release`` and ``res_valid`` must then be known for 40 cycles. The
payload of those handshakes (``bank_release_id``, ``res_slot``,
``res_block``, ``res_status``) and the RAM read data stay unknown until
their first transfer. The test then loads and decodes every block of
``dv/tests/cases/lanes32.blk`` that fits the lane count, the first one
straight after reset, and checks the hard decisions, iteration count and
the syndrome, CRC and retry flags against the model's values. At 13 lanes
these are nine blocks: BG1 at Zc 2 and 10, and BG2 at Zc 7.
``make pnr-rtl`` runs the same blocks on the RTL core.

The flow writes ``6_final.v`` flat and without its physical-only cells
(taps, fillers and decaps), so ``empty.v`` only matters for a netlist
written with them. The cell models have no delays, so the clock tree
orders the flops by simulation steps alone. The flow puts every register
seven buffers behind ``clk`` and the macros two or three, and the macro
models update their outputs with nonblocking assignments, so neither
group sees the other's new values at the edge that made them. A tree with
registers at different depths would have to be checked again.

``make pnr`` passes on the current core RTL at 13 lanes. Synthesis gives
49,138 cells, and after the repairs the core holds 58,710 standard cells and
19 macros at 42.7 percent utilization, with 3,622 hold buffers, all added at
the clock tree. The hold repair after global routing finds no violation.
Detailed routing on four threads leaves 17,474, 3,380, 2,754 and 76
violations after its four iterations and none after its closing repair
passes, and every one of the 56,572 signal nets is routed. The figures of
``uln_pnr.rpt`` on the final database are below (ps, extracted wires,
propagated clocks).

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup worst / total
     - Hold worst / total
     - Output setup worst
     - Output hold worst
     - Input hold worst
   * - WC
     - +655.3 / 0
     - +39.3 / 0
     - +749.1 (``fill_rd_data[33]``)
     - +238.1 (``res_block[5]``)
     - +112.4 (``rst_n``)
   * - BC
     - +910.4 / 0
     - +14.8 / 0
     - +910.4 (``fill_rd_data[62]``)
     - +169.4 (``bank_release``)
     - +74.6 (``rst_n``)

The worst setup path at WC runs from the ``comb_core`` input to a channel
bank's read address, and the worst hold path at both corners is a shift
register stage of the unload. Time and peak resident memory of each stage,
from the section ``flow stages`` of the report:

.. list-table::
   :header-rows: 1

   * - Stage
     - Time
     - Peak memory
   * - synthesis (``1_*``)
     - 1 min 16 s
     - 0.4 GB
   * - floorplan, macro placement, taps and power grid (``2_*``)
     - 55 s
     - 0.5 GB
   * - global placement, resizing and detailed placement (``3_*``)
     - 5 min 35 s
     - 0.9 GB
   * - clock tree and its repairs (``4_1_cts``)
     - 1 min 43 s
     - 0.9 GB
   * - global routing and its repairs (``5_1_grt``)
     - 7 min 34 s
     - 1.7 GB
   * - detailed routing (``5_2_route``) on four threads
     - 55 min 22 s
     - 18.9 GB
   * - fill, GDS merge and final report with extraction (``5_3``, ``6_*``)
     - 3 min 50 s
     - 2.0 GB
   * - whole flow
     - 1 h 16 min 15 s
     - 18.9 GB

.. list-table::
   :header-rows: 1

   * - Run (13 lanes, current core RTL)
     - Result
     - Make target
   * - routed netlist (``6_final.v``), started from X
     - control outputs known for 40 cycles after one cycle of reset, 9 of 9 blocks as the model, in 5 min 4 s at 0.53 GB
     - ``make pnr-gate``
   * - synthesized netlist, started from X
     - control outputs known for 40 cycles after one cycle of reset, 9 of 9 blocks as the model
     - ``make pnr-gate-synth``
   * - the same blocks on the RTL core
     - 9 of 9 blocks as the model
     - ``make pnr-rtl``

Hold
~~~~

Every port of the block is timed against a register in the SoC whose clock
comes through a tree as deep as the block's own. ``syn/constraint.sdc``
therefore gives each input and output delay with ``-reference_pin`` on the
clock pin of one of the block's registers (the first ``res_status`` bit in
the core, and the first AXI-Lite read data bit in the top without its
cores). An input is launched and an output captured when the clock
reaches that pin, which after the clock tree is the propagated latency of
each corner and before it the ideal edge, so no clock latency is set by
hand. The budget stays 40 percent of the period for each side, with
separate minimum delays of 5 percent, and ``rst_n`` has its own budget of
200 ps maximum and 40 ps minimum. OpenSTA launches an input with a
reference pin at the ideal edge before the clock is propagated, even when
the clock has an ideal latency, so the block clock has none. A latency on a
virtual clock would serve only one corner, because OpenSTA reads ``-min``
and ``-max`` latencies as early and late, not per corner.

With this constraint two groups of paths need hold buffers. The first are
inputs that reach a register or a macro through little logic, where the
capturing register or macro is clocked later than the reference register. The
second are RAM macro pins driven straight from flip-flops. The flow builds
the macros a clock tree of their own, which reaches them later than the
register tree, and the register-file macro models have a hold time of
50 ps on every input against a clock-to-output of about 54 ps.

The table counts the hold buffers of the 13-lane core by the scope of each
buffer's instance name in the final database (section ``hold buffers per
unit`` of ``uln_pnr.rpt``), with the 10 ps hold margin. The first column is
the earlier layout of the same core RTL (49,138 cells from synthesis in
both), whose SoC registers were virtual clocks
with one latency for both corners (320 ps early and 470 ps late for inputs,
470 ps for outputs), and the second is ``make pnr`` with the reference pin.
Detailed routing added none in either.

.. list-table::
   :header-rows: 1

   * - Scope
     - Virtual clocks
     - Reference pin
   * - channel memory, its bank RAM macro pins included
     - 2,007
     - 1,596
   * - check-message RAM macro pins
     - 1,249
     - 1,249
   * - APP RAM macro pins
     - 578
     - 578
   * - ports of ``uln_core_top``
     - 440
     - 7
   * - Q RAM macro pins
     - 156
     - 156
   * - sign RAM, issue and info RAM
     - 36
     - 36
   * - total
     - 4,466
     - 3,622

With the virtual clocks the output ports failed hold at BC (worst
-40.2 ps), because their capture clock carried the WC latency at both
corners, and the inputs needed buffers at WC, where they were launched with
the BC latency. The reference pin removes both.

Performance
-----------

Each figure below was measured by the make target named with it, in RTL
simulation at ``LANES`` 384 unless a lane count is given, except where it is
marked as a prediction of the code-table generator. The generic gate counts
under Size of the top without its cores come from the Yosys command given
there. The figures against the specification's targets and the sign-off
figures are in the README.

Decoder cycle budget
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
     - Source
   * - BG1, Zc 384, 46 layers, 8 iterations, early termination off, natural orders
     - 3,785
     - ``make code-rom`` (generator prediction)
   * - same block, generated orders
     - 2,952
     - ``make code-rom`` (prediction) and ``make run-core_bg1_z384`` (measured in RTL)
   * - of which fixed overhead (start to first read, drain to result, 22-column unload)
     - 61
     - ``make run-core_bg1_z384``
   * - BG2, 42 layers, 8 iterations, generated orders
     - 2,090
     - ``make code-rom`` (prediction)
   * - limit for 2.5 payload bits per cycle (8,424 bits)
     - 3,369
     - specification

The generator's pipeline model assumes the leaf latencies as instantiated:
channel read 2 cycles, shifter 2 stages, minimum search 2 and update 2
cycles. Changing any of them requires regenerating the code table.

Input path fill times
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case (BG1, Zc 384, RV 0, no memory stalls)
     - Filler bits
     - Cycles per block, back to back
     - Ideal at 64 LLRs per cycle
   * - A = 8,000, E = 25,344, Qm 1
     - 424
     - 449
     - 396
   * - A = 8,000, E = 64,000, Qm 2
     - 424
     - 1,153
     - 1,000
   * - A = 8,000, E = 64,000, Qm 8
     - 424
     - 1,153
     - 1,000
   * - A = 8,424, E = 64,000, Qm 2
     - 0
     - 1,005
     - 1,000

These figures come from the input-path unit test (``make run-rr_unit``). A
lone block of the last row takes 1,088 cycles from its command to the loaded
report, and one of the second row 1,236.

Filler bits set the difference. Without filler, every stream of an RV 0
block stays aligned to 64 circular-buffer positions, because Zc 384 and Ncb
are multiples of 64, so a run never splits. The 424 filler bits of
A = 8,000 shift every later position by 40 within its 64, and from there
each run that reaches a column boundary splits into two pieces. The
top-level fill test uses A = 8,424, which has no filler.

HARQ pass times
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case (BG1, Zc 384, Ncb of 66 columns, E = 64,000)
     - HARQ bus
     - Cycles
   * - pass, first transmission
     - always ready, 40 to 120 cycles latency
     - 392
   * - pass, first transmission
     - 70% ready, 20 to 200 cycles latency
     - 392 to 402
   * - pass, combining
     - always ready
     - 401
   * - pass, combining
     - 70% ready
     - 464 to 478
   * - fill modelled in the test
     -
     - 1,153
   * - block to block, back to back
     - always ready
     - 1,154
   * - block to block, back to back
     - 70% ready
     - 1,144 to 1,168
   * - fill and pass in series
     -
     - 1,545 to 1,631
   * - budget, half a block time of 2,952 cycles
     -
     - 1,476

These figures come from the combiner unit test (``make run-harq_unit``),
which runs the combiner with the HARQ master, the data mover and the channel
memories of two cores at ``LANES`` 384. The pass is counted from the input
path's loaded report to the report to the sequencer. The input path is
modelled there with a fill of 1,153 cycles, the figure that
``make run-rr_unit`` measures at E = 64,000 for a block with 424 filler
bits. Fill and pass in series miss the budget of half a block time for
filling a bank with its HARQ pass. Because each pass overlaps the next fill,
blocks that arrive back to back still finish within the budget of a block
time. The figures with 70% ready depend on the bus's random sequence.

Companded pass in bus beats
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A companded column has fewer bytes, but its bytes start at j B(Zc) within
the block, and a column that is not a whole number of 64-byte words can
touch one word more than its length needs. In format 1 at Zc 64 the
48-byte columns at offsets 0, 48, 96 and 144 touch 1, 2, 2 and 1 words, so
four columns take six beats where format 0 takes four. The pass is
therefore measured in bus beats per block, on the HARQ master, by
``make run-tb_compand_beats``. Each case is a BG1 combining block with the
full buffer of 66 columns, on a quiet HARQ master.

.. list-table::
   :header-rows: 1

   * - Case
     - Format
     - Read beats per block
     - Write beats per block
   * - BG1, Zc 384
     - 0
     - 396
     - 396
   * - BG1, Zc 384
     - 1
     - 330
     - 330
   * - BG1, Zc 384
     - 2
     - 198
     - 198
   * - BG1, Zc 64
     - 0
     - 66
     - 66
   * - BG1, Zc 64
     - 1
     - 99
     - 99

Every figure equals the sum over the block's columns of the words each
column touches. A first transmission writes as many beats and reads none. In
format 1 at Zc 384 a 288-byte column touches five words, so the block takes
330 beats against the 297 that its 19,008 bytes fill.

Fill at the top level
~~~~~~~~~~~~~~~~~~~~~

``make run-tb_fill_harq`` measures the fill of a BG1 Zc 384 block with
A = 8,424 (no filler) at the top level with a quiet memory, once without
HARQ and once as a HARQ first transmission. The interval is the time
between blocks handed to the cores when the jobs are posted together, and
the hand-over is the time from the sequencer's fill command to the bank
handed over for a job alone.

.. list-table::
   :header-rows: 1

   * - Case
     - Without HARQ
     - HARQ first transmission
   * - E_r = 64,000, interval
     - 1,005
     - 1,005
   * - E_r = 64,000, hand-over
     - 1,090
     - 1,480 (fill 1,088, pass 392)
   * - E_r = 25,344, interval
     - 401
     - 403
   * - E_r = 25,344, hand-over
     - 468
     - 858
   * - budget, half a block time
     - 1,476
     - 1,476

With HARQ the hand-over at E_r = 64,000 misses the budget, because the pass
follows the fill. The interval stays at that of the fill, because each pass
overlaps the next fill.

Encoder core times
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case (BG1, Zc 384, reader always ready)
     - Cycles
   * - first column loaded to ``cw_valid``
     - 357
   * - block to block, back to back
     - 335

These figures come from the encoder core unit test
(``make run-enc_core_unit``) at ``LANES`` 384. Back to back, the interval is
set by the step walk, because the next program starts only after the last
parity column of the current block has been written.

Encode path rate
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case (BG1, Zc 384, C = 3, E_r = 25,344, memory always ready)
     - Coded bits per cycle
   * - Qm 2, while write beats flow
     - 56.9 (one beat per 9.0 cycles)
   * - Qm 2, first token to job result
     - 35.2 to 35.7
   * - Qm 8, while write beats flow
     - 56.0 (one beat per 9.1 cycles)
   * - Qm 8, first token to job result
     - 35.1 to 36.6
   * - budget, sustained
     - 32

These figures come from the encode-path unit test with ``uln_enc_core``
(``make run-encpath_unit``). A block with a small Zc takes one cycle per
piece of at most Zc bits on both sides of the core, so its rate is far lower.

At the top level, eight BG1 Zc 384 encodes of G = 25,344 posted together
give 50.6 coded bits per cycle between the first and the last record
response (``make run-tb_encode_throughput``).

Data mover rate
~~~~~~~~~~~~~~~

A read client of the data mover sustains 0.998 beats per cycle at 200
cycles of memory latency, against a budget of one beat per cycle
(``make run-dma_unit``).

Full build
~~~~~~~~~~

``make synth`` gives the totals in the sign-off table of the README. The
table below gives each unit of that run after pre-placement buffering,
linked into the two-core build and timed at the slow corner, ``rst_n``
paths included. The worst slack of a unit is taken over the endpoints
inside it. Every unit has TNS 0.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Worst slack (ps)
     - Worst path
   * - each decoder core
     - 898,596
     - 354
     - 191,811
     - +1,109.4
     - scheduler FIFO to the issue's next-edge register
   * - data master
     - 236,404
     - 95
     - 57,007
     - +765.8
     - read split burst count to page
   * - input path
     - 270,499
     - 0
     - 34,442
     - +739.2
     - scaler first product stage
   * - encoder
     - 190,633
     - 12
     - 27,661
     - +765.2
     - pack beat count to job offset
   * - HARQ combiner
     - 385,251
     - 0
     - 46,660
     - +892.4
     - ``rst_n`` to the pass's lane valid flags
   * - segmentation and concatenation
     - 94,861
     - 0
     - 13,283
     - +875.0
     - writer beat count to request address
   * - HARQ master
     - 71,934
     - 26
     - 17,000
     - +891.2
     - read split burst count to page
   * - front end
     - 56,019
     - 0
     - 7,637
     - +885.2
     - ``rst_n`` to a job table slot flag
   * - port buffers and glue
     - 17,413
     - 0
     - 1,615
     - +522.1
     - ``rst_n`` to ``s_axil_bvalid``

Within a core, the drain (278,487 cells), the minimum search (188,896),
the shifter (154,522) and the channel banks (135,069) hold most of the
cells, followed by the issue (51,880), the block control (28,138), the
layer scheduler (24,102) and the CB CRC (17,050). The same report lists
them per core.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Make target
   * - run time and peak memory of ``make synth`` (``make -j2 synth SYN_THREADS=4``)
     - core synthesis 55 min and 5.6 GB, top without cores 47 min and 3.3 GB beside it, buffering of the core 9 min and of the top 9 min, link and timing 10 min, 1 h 26 min in all, largest process 10.4 GB
     - ``make synth``
   * - one core at 384 lanes, older core RTL (before the registered APP and sign write controls)
     - 793,174 cells and 354 macros as synthesized, worst slack -932.1 ps (channel bank read enable from the issue), and +746.7 ps after buffering
     - ``make synth-core SYN_CORE_LANES=384``
   * - the ``make synth`` chain at 13 lanes (``make synth SYN_LANES=13 SYN_THREADS=2``), current RTL
     - 936,956 cells, each core 55,354 cells and 19 macros, worst slack +622.7 ps (``rst_n`` to ``s_axil_bvalid``), worst ``rst_n`` slack +865.5 ps to a register (``finished[1]`` of the job table, through the completion unit) and +1,338.7 ps to a macro pin (a channel bank read address, through the input path), TNS 0. Synthesis 21 min and 1.9 GB with both netlists at once, buffering and link 9 min and 4.4 GB
     - ``make synth SYN_LANES=13``
   * - the ``make synth`` chain at 32 lanes, older core RTL
     - 1,052,412 cells, each core 105,113 cells and 34 macros, worst slack +588.5 ps (``rst_n`` to ``s_axil_bvalid``), data paths +692.4 ps
     - ``make synth SYN_LANES=32``

Core size
~~~~~~~~~

Nearly all of a core scales with ``LANES``. The layer scheduler grows only
through the lifting sizes it has to serve: its shifts, rotations and fill
bounds are as wide as the largest lifting size that fits (4 bits at 13
lanes, 9 at 384), and its 20-entry read queue holds 36 bits per entry at 13
lanes and 56 at 384. Every other field that holds a shift, rotation or
fill bound is as wide as ``LANES`` needs, and so are the unload's rotation
table and bit count. At 13 lanes the core is 49,094 cells, with a worst
slack of +906.8 ps after pre-placement buffering
(``make synth-core SYN_CORE_LANES=13``), whose report also gives the cells
of each block in the table below. The code tables of the scheduler do not
depend on ``LANES`` and keep the core above the specification's 40,000
cells, up to which a block is placed whole.

.. list-table::
   :header-rows: 1

   * - Block (13 lanes)
     - Cells
     - Made of
   * - layer scheduler (``u_sched``) and read queue
     - 12,461
     - the code table lookups, the shift reduction and the read-order pipeline
   * - drain (``u_drain``)
     - 9,725
     - the update stage and the four latched results in flops
   * - minimum search (``u_min``)
     - 6,454
     - per lane the old-message subtraction, saturation, min1, min2, index and sign tracking with the offset, over two pipeline stages
   * - unload (``u_unload``)
     - 3,777
     - per-column rotations and the result buffer
   * - CB CRC (``u_crc``)
     - 4,144
     - the CRC update over one column per cycle for each selectable polynomial
   * - issue (``u_issue``)
     - 3,954
     - the forwarded APP and sign words, the shifter input select, the old-message pipeline, scoreboard, free list and candidate registers
   * - channel banks (``u_chan_mem``)
     - 3,990
     - two banks, filler and written masks, the read return muxes and the output register
   * - shifter, block control, termination and RAM macros
     - 4,589
     - the rest

Size of the top without its cores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-top-rest`` synthesizes the default build at ``LANES`` 384 in
the OpenROAD flow on ASAP7 with both decoder cores as black boxes. It gives
942,509 cells and 160,616 um2 (macros counted as one cell each), with a
worst slack of +787.4 ps on data paths at the slow corner before placement.
These figures come from an earlier run of that target. The netlist of the
top without cores made by the last ``make synth`` has 942,887 cells before
its buffering.

.. list-table::
   :header-rows: 1

   * - Unit
     - ASAP7 cells
   * - input path (``rtl/rr``)
     - 239,399
   * - data master (``rtl/dma``, 95 RAM macros)
     - 209,609
   * - encode path (``rtl/enc``)
     - 167,649
   * - HARQ combiner (``rtl/harq``)
     - 115,280
   * - segmentation and concatenation
     - 84,301
   * - HARQ master
     - 64,583
   * - job front end
     - 51,213
   * - glue logic of the top
     - 10,473

Each of the four largest units was also synthesized alone to see where its
cells are. The unit is read through ``read_slang`` with the top's file list
and the macro models, the macros are kept as black boxes, and Yosys maps the
unit to its generic gate library:

.. code-block:: text

   yosys -p "read_slang --allow-toplevel-iface-ports --keep-hierarchy -Irtl -Iinclude \
       $(python3 scripts/flist.py rtl/uln_top.f) syn/models/*.sv --top <unit> -G LANES=384; \
       hierarchy -top <unit>; blackbox fake*; synth -top <unit>; stat"

The data master is read with the parameters of its instance in ``uln_top``
instead of ``LANES``. These are generic Yosys gates (AND, MUX, flip-flop and
the like), not ASAP7 cells, so they compare units and submodules with each
other but not with the flow's figures.

.. list-table::
   :header-rows: 1

   * - Unit
     - Generic gates
     - Largest parts
   * - ``uln_input_path``
     - 171,678
     - scaler 74,823, accumulator 59,180, de-interleaver 27,410
   * - ``uln_dma_master`` (data master)
     - 101,722
     - eight byte rotators 29,256, four read output queues 19,084, four read burst queues 10,502
   * - ``uln_enc_path``
     - 100,937
     - segmenter, pack and its beat queue, shifter, step program, TB CRC
   * - ``uln_harq_combine``
     - 74,872
     - per-column pass 70,487

Input path. The scaler's 128 multipliers, two per LLR lane at 64 lanes, are
the largest part. The first product, LLR magnitude times the 12-bit scale,
is held at 8,064 when it is larger. Every gain is at least 1.0, so such a
product always clips to 31 and the result is unchanged, and the gain
multiplier is 13 by 8 bits. The accumulator is made of column-wide logic:
384 saturating adders, a four-way select of the old column between the bank
and the two forwarded writes, and the write and forwarding registers of
3,072 bits each. The bank port writes whole columns, so that width stays.
The de-interleaver holds two windows of 512 LLRs in flops and gathers a
stream from the 3,072-bit window through a shifter.

Data master. Every client realigns its own data with a 512-bit byte rotator
of one stage of six byte-mux levels, eight in all (four read, four write).
The data master meets timing with +792.8 ps in ``make synth-top-rest``.
Each read client's output queue holds five beats of 531 bits in flops. The
beat buffers are RAM macros. A further saving would realign read data once
on the shared R channel before it is buffered. That needs a previous-beat
register per client and a rework of the flush beat, and is not done.

Encode path. No part dominates. The encoder's column buffers are RAM macros.
The rest is the segmenter's two-beat window and chunk shifter, the packer
and its six-beat queue in flops (kept under 4,096 bits), the one-bit-wide
shifter for any lifting size, the step program's shift table read as logic,
and separate TB CRC-24 and CRC-16 engines over half a beat per cycle. The
coded-bit writer is the group writer ``uln_group_writer``, which the
concatenator's payload writer uses too.

HARQ combiner. The pass is almost the whole unit. It holds three columns of
3,072 bits in flops (the gathered stored column and two write-back buffers),
combines all 384 lanes of a column in one cycle with 384 saturating adders
and their filler and lane masks, and selects each write-back beat from 12
candidates. A column takes six bus beats at Zc 384, so combining 64 lanes
per beat as the stored bytes arrive would need only 64 adders. That would
move the bank read ahead of the stored bytes and is not done.
