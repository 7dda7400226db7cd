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
