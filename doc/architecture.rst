Architecture
============

Uelen-LDPC decodes and encodes 5G NR LDPC transport blocks. Software places
descriptors in eight rings in system memory. The job front end fetches them
into job slots, the segmentation unit derives the code parameters, and each
code block passes in order through the input path, one of the decoder cores
and the concatenator, which writes the payload and the per-block reports.
The completion writer closes each job with a record in the completion ring.
The whole subsystem runs on one clock with one synchronous reset.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Function
   * - Job front end
     - ``uln_job_fe``, ``uln_regs``, ``uln_ring_fetch``, ``uln_queue_arb``, ``uln_job_table``, ``uln_completion``, ``uln_irq_coalesce``
     - registers, descriptor rings, strict and weighted arbitration, job slots, abort, kill, quiesce, completion ring, interrupt coalescing
   * - Data mover
     - ``uln_dma_master``, ``uln_dma_rd``, ``uln_dma_wr``, ``uln_dma_client_arb``
     - one instance per AXI4 master, bursts split at 4 KB and 64 beats, up to 32 outstanding per direction, realignment, error capture per job slot
   * - Segmentation
     - ``uln_seg_calc``
     - descriptor validation and the parameters of every block, with one sequential divider
   * - Decode sequencer
     - ``uln_dec_seq``
     - channel-bank allocation across cores, fill commands, core start, results in block order
   * - Input path
     - ``uln_input_path``, ``uln_llr_scale``, ``uln_rr_deinterleave``, ``uln_rr_deselect``, ``uln_rr_accum``
     - LLR scaling with CSI, de-interleaving, de-selection and repetition accumulation at 64 LLRs per cycle
   * - Decoder core
     - ``uln_dec_core``, ``uln_chan_mem``, ``uln_qc_shifter``, ``uln_cnu_min``, ``uln_cnu_upd`` and the scheduler, termination and unload modules
     - layered offset min-sum over ``LANES`` lanes with hazard scoreboard, early termination, retry and CB CRC
   * - Concatenator
     - ``uln_cb_concat``, ``uln_crc``
     - payload packing at any alignment, TB CRC check, report words, job result
   * - Encode path
     - ``uln_enc_path``, ``uln_tb_segment``, ``uln_enc_core``, ``uln_rm_setup``, ``uln_rm_select``, ``uln_rm_interleave``, ``uln_enc_pack``
     - payload read with TB CRC, segmentation with CB CRC and filler, QC encoding, bit selection, interleaving and coded-bit writes

The code table ``uln_code_rom_pkg`` is the only generated RTL. Its generator
reads base graphs, lifting-size sets and shift coefficients from py3gpp and
chooses the layer order and the per-layer column orders with a cycle-level
simulation of the core pipeline.

Decode flow
-----------

1. The ring fetch unit reads one descriptor into a free job slot. The job is
   dispatched to the segmentation unit, which validates it and emits one
   token per block and a job-end token.
2. The sequencer gives each block a free channel bank in a core and sends a
   fill command to the input path with the block's LLR and CSI addresses.
3. The input path scales 64 LLRs per cycle, cuts the block into windows of
   64 symbols, emits one run per stream per window, maps runs to circular
   buffer positions and accumulates them into the bank column by column.
4. When the bank is full the core decodes it. The other bank of the core can
   be filled meanwhile.
5. The concatenator reads the results in block order, writes the payload
   and the reports, checks the TB CRC and reports the job to the completion
   writer when every write has its response.

Kill and flush
--------------

A kill (abort or bus error) never stops a stage. Reads always deliver the
requested number of bytes, so a partial block still closes. The sequencer
releases a killed job's filled banks without decoding, a core stops a killed
block at the next layer boundary, and the concatenator drops the job's
results without writing them. The job-end token reaches the concatenator
after every block of the job, and the completion follows once the data
mover has no transaction of the job outstanding.

Data mover
----------

Each master has one read engine and one write engine shared by its clients
through round-robin arbiters. A request is cut at 4 KB boundaries and at 64
beats into bursts with 64-byte aligned addresses. A read burst is issued only
when the client's buffer has room for the whole burst, which is reserved at
issue, so R is always accepted. Read data passes a two-stage byte rotator so
the first requested byte leaves in lane 0. A write burst is issued only when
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
   * - every write client
     - 128
     - sustains one beat per cycle

Kill is registered inside the data mover, so a burst granted in the cycle a
kill rises is still issued. Bursts of a killed slot that are not yet issued
are skipped: reads deliver zero bytes with the error flag set, writes take
their data and drop it. Descriptor fetches and completion records are never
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
lost, and the first write of a column in a block starts from zero.

.. list-table::
   :header-rows: 1

   * - Case (Zc 384, no memory stalls)
     - Cycles per block, back to back
     - Ideal at 64 LLRs per cycle
   * - E = 25,344, Qm 1
     - 449
     - 396
   * - E = 64,000, Qm 2
     - 1,153
     - 1,000
   * - E = 64,000, Qm 8
     - 1,153
     - 1,000

A run that crosses a column boundary, the filler start or Ncb costs one
cycle more. These figures come from the input-path unit test
(``make run-rr_unit``).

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
   * - requirement, sustained
     - 32

These figures come from the encode-path unit test with ``uln_enc_core``
(``make run-encpath_unit``). A block with a small Zc takes one cycle per
piece of at most Zc bits on both sides of the core, so its rate is far lower.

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
coefficients are reduced modulo Zc at block start by conditional
subtraction, with Zc written as a times 2 to the j. The minimum search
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

The termination unit forms, per drained layer, the parity of the written hard
decisions and whether any of them changed against the read-time hard decision
in the Q buffer, and keeps the counter of consecutive good layers. The stop
decision for a layer takes effect before the next layer writes. After a stop,
the rest of an open layer is read without effect and dropped, so the
scoreboard, the Q buffer and the result queue are empty when the unload
starts. The unload reads the information columns through the shifter with the
inverse rotation into the result buffer and checks the CB CRC on the way. A
block whose CRC fails is decoded again from the unchanged channel bank with
the retry offset when retry is enabled.

Cycle budget
------------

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
     - requirement

The generator's pipeline model assumes the leaf latencies as instantiated:
channel read 2 cycles, shifter 2 stages, minimum search 2 and update 2
cycles. Changing any of them requires regenerating the code table.
