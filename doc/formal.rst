Formal proofs
=============

The formal proofs run SymbiYosys on small configurations of the units where
simulation is least likely to reach a fault: the saturating adders of the
datapath, the descriptor and completion paths of the job front end, and the
APP scoreboard of the decoder core. Each harness in ``formal/`` instantiates
the RTL, drives the unit's inputs as free variables, constrains them with
immediate assumptions and checks immediate assertions. Yosys reads the
harnesses and the RTL through ``read_slang``. Every property also exists as
concurrent SVA in a checker that Verilator runs in the unit tests.

A proof labelled unbounded holds in every reachable state. A bounded proof
holds for every trace of the stated number of cycles from reset.

Results
-------

Run times were measured with the proofs run one after another under
``make formal``, which takes about 14 minutes. Sizes not listed are the module
defaults.

.. list-table::
   :header-rows: 1
   :widths: 24 13 15 8 9 10 21

   * - Property
     - Module and proof
     - Size
     - Engine
     - Depth
     - Result
     - Concurrent twin
   * - Q is saturated to -255 to 255 and never takes the code -256
     - ``uln_cnu_min``, proof ``formal_cnu_min``
     - LANES 4, and LANES 1 with both latencies 3
     - abc pdr
     - unbounded
     - proved in 24 s
     - ``a_q_range`` in ``rtl/chk/uln_datapath_chk_cnu_min.sv``
   * - The stored minima satisfy min1' <= min2' <= 31 - offset
     - ``uln_cnu_min``
     - as above
     - abc pdr
     - unbounded
     - proved with the row above
     - ``a_res_minima`` in the same file
   * - APP is saturated to -255 to 255 and its hard decision is its sign bit
     - ``uln_cnu_upd``, proof ``formal_cnu_upd``
     - LANES 4, and LANES 1 with UPD_LATENCY 3
     - abc pdr
     - unbounded
     - proved in 3 s
     - ``a_app_range`` and ``a_hd`` in ``rtl/chk/uln_datapath_chk_cnu_upd.sv``
   * - A combined soft value written to the bank is within -127 to 127
     - ``uln_rr_accum``, proof ``formal_rr_accum``
     - LANES 4 and 1
     - abc pdr
     - unbounded
     - proved in 4 s
     - ``a_soft_range`` in ``formal/uln_formal_rr_accum_chk.sv``
   * - No column is issued while a write of that column is in flight, unless
       the write arrives in the same cycle, and an APP read delivers the
       latest value of its column
     - ``uln_core_issue``, proof ``formal_core_issue``
     - LANES 4 and 1, 4 columns
     - abc pdr
     - unbounded
     - proved in 4 s
     - ``a_no_read_in_flight`` and ``a_read_latest`` in
       ``formal/uln_formal_core_issue_chk.sv``
   * - CONS and SEQ of a ring advance exactly once per descriptor copied into
       a slot
     - ``uln_ring_fetch``, ``uln_job_table``, ``uln_queue_arb``, proof ``formal_fe_cons``
     - JOB_SLOTS 2, two rings of 2 or 3 entries
     - abc pdr
     - unbounded
     - proved in 10 s
     - ``a_cons_per_copy`` in ``formal/uln_formal_fe_jobs_chk.sv``
   * - A descriptor is copied only into a slot that holds no job
     - as above, proof ``formal_fe_slot``
     - as above
     - abc pdr
     - unbounded
     - proved in 76 s
     - ``a_copy_into_free_slot``
   * - A descriptor is copied only while its ring holds a posted entry
     - as above, proof ``formal_fe_posted``
     - as above
     - abc pdr
     - unbounded
     - fails with a trace of 22 cycles, found in 349 s
     - ``a_copy_posted``
   * - The descriptor copied as entry i of ring q is the one read from that
       entry
     - as above, proof ``formal_fe_entry``
     - as above
     - abc pdr
     - unbounded
     - fails with a trace of 13 cycles, found in 15 s
     - ``a_copy_entry``
   * - A slot is reserved only from the free list, at most once in three
       cycles, and is copied into or given back only by its own fetch
     - as above, proof ``formal_fe_handoff``
     - as above
     - abc pdr
     - unbounded
     - proved in 64 s
     - ``a_reserve_free`` and ``a_fetch_reserved``
   * - Every job in a slot gets one completion record, committed outside an
       abort decision, and its slot is freed only by that record's write
       response, in issue order
     - ``uln_job_table``, ``uln_completion``, proof ``formal_fe_owner``
     - JOB_SLOTS 2, completion ring of 2 or 3 records
     - abc pdr
     - unbounded
     - proved in 37 s
     - ``a_record_owner`` and ``a_free_in_order``
   * - CPL_PROD advances exactly once per successful record write response,
       and each record goes to the next ring entry and never over one that
       software has not consumed
     - as above, proof ``formal_fe_ring``
     - as above
     - abc pdr
     - unbounded
     - proved in 12 s
     - ``a_prod_per_response``, ``a_record_address`` and ``a_record_room``
   * - A record names the queue, ring index and sequence number of the job in
       its slot
     - as above, proof ``formal_fe_content``
     - as above
     - abc pdr
     - unbounded
     - proved in 64 s
     - ``a_record_names_job``
   * - A record that is due is committed within 4 cycles while the ring has
       room, the write engine is ready and no abort is being decided
     - as above, proof ``formal_fe_progress``
     - as above
     - smtbmc yices
     - 28 cycles
     - holds to 28 cycles, 62 s
     - ``a_record_progress``
   * - A HARQ process is never combined by two jobs at once
     - HARQ lock
     - 
     - 
     - 
     - not built
     - 

The front-end properties without a listed twin file are in
``formal/uln_formal_fe_jobs_chk.sv``.

Harness assumptions
-------------------

Every harness starts in reset for one cycle. The datapath harnesses leave
all data inputs free, including the bank read data of ``uln_rr_accum``, so
their results hold whatever the neighbouring units deliver. The minimum
search is fed whole layers (a first edge starts each layer) with one offset
per layer.

The issue harness connects an APP memory built from ``uln_ram_1r1w`` and
models the pipeline behind the issue as free writes. A write may come only
for a column with a read in flight, in any order and after any delay, and a
flush discards the reads in flight. The core must therefore write only
columns with a read in flight and never deliver a write after the flush for a
read issued before it. ``a_pending_write`` and ``a_clean_scoreboard`` in
``rtl/chk/uln_core_chk.sv`` check these conditions in simulation.

The front end is proved in two parts that share ``uln_job_table``.
``uln_formal_fe_fetch`` contains the arbiter, the ring fetch and the job
table, and abstracts the completion writer. ``uln_formal_fe_records``
contains the job table and the completion writer, and abstracts the fetch.
Each part assumes of the other what the other proves (the hand-off
and record-owner rows above). Neither part's outputs depend on the other's
outputs in the same cycle, so the two proofs together cover the joined
units. In both parts the read and write engines answer only requests that
are outstanding, in order. Software posts one descriptor at a time into a
ring that is not full, holds PROD at zero while the ring is disabled, and
consumes records only up to CPL_PROD. Ring sizes and the completion ring
size are fixed for the whole trace. A job returns from the pipeline only
after it was dispatched, and an abort is written only while no other abort is
being decided. A record is due when its job has come back from the pipeline,
or was killed before the pipeline took it, and its slot is not busy. The
descriptor read data carries its own address in the TAG field, which lets
the entry check follow the data. The simulation twin pairs each read
response with its request address instead.

Every passing proof was also run against a copy of the RTL with one seeded
fault in the checked logic, and each of these runs failed.

Descriptor fetch after an error response
----------------------------------------

Two front-end proofs fail, and both traces start the same way. Ring 1 holds
two posted descriptors. The fetch of entry 0 returns an error response, and
in the cycle that response is processed the arbiter grants the fetch of
entry 1. ``uln_ring_fetch`` counts a fetch as in flight only from the cycle
after its grant, so the error finds no fetch in flight for the ring, and
``drop`` stays clear. The response for entry 1 is then copied as entry 0,
with FETCH_ERROR still set or just after software has cleared it. Once
FETCH_ERROR is clear the ring fetches from CONS again, so entry 1 is copied a
second time and entry 0 is never run. In the longer trace a later copy is made
from a ring in which CONS already equals PROD. Counting a fetch as in flight
from its grant, or holding the grant while an error response of the same ring
waits in the response register, would close this window.

The grant case has since been closed in ``uln_ring_fetch`` by counting a
grant of the same cycle when an error response or a disable marks the ring's
responses to be dropped. The results above were obtained before that change,
and ``formal_fe_entry`` and ``formal_fe_posted`` have not been rerun on it.

Running
-------

``make formal`` runs every proof and fails when any of them fails, errors,
times out or ends undecided. Every other proof is also a test with a limit of
two minutes a task, run as ``make run-formal_cnu_min`` for example.
``formal_fe_slot`` and ``formal_fe_posted`` run under ``make formal`` only,
because their run times reach or pass that limit. The run time of a pdr proof
on the front end can differ by a factor of two from one run to the next. Results and logs go to ``build/formal/``, and the trace of a failed
proof is written to its folder as a VCD file.
