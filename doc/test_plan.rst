#########
Test plan
#########

The slice is verified at its ports against one transaction-level reference model
(``jun_ref_model``), written from the interface specification and its flows. The
testbench in ``dv/top`` holds the RN, SN and mesh models, the scoreboard, and a
checker module of concurrent assertions bound to ``jun_hn``. One test runs per
simulation, chosen with ``+test=NAME`` and seeded with ``+seed=N``. A run prints
``TEST PASSED`` only when every check passed and at least one ran.

The top ``jun_hn`` is being integrated. The directed tests have run against it in the
simulator of record with seed 1, and the results are given under Status. The reference
model passes its own self-test (``tb_ref_model``) on sequences worked out by hand from
the specification.

Environment
===========

* The mesh model gives credits on the three Home TX channels, withholding them at
  random with ``+backpressure``, and sends on the RX channels only against credits
  that Home returned. It carries the direct RN and SN messages (DWT data, the SN's
  DBIDResp, Persist, TagMatch and DMT CompData) with a delay of up to 16 cycles.
* Each RN model keeps its lines in I, SC, UC, UCE, UD or UDP, answers snoops from
  the state it holds when the snoop arrives, and picks among the legal responses at
  random. It chooses WriteDataCancel, CAH, separate or combined CompAck, ExpCompAck
  and the QoS class per request, and re-sends a retried request after its PCrdGrant,
  oldest first for each class.
* The SN model holds memory, a poison bit per word and a point of persistence. It
  answers within 4 to 40 cycles (fixed 40 cycles for the bandwidth run), chooses
  separate or combined responses, sends SnNotice with every direct message, checks
  parity on direct data and sets ``data_fault``, and injects NDERR, DERR and silence
  (all or nothing) by percentage.
* The scoreboard joins data beats, feeds every flit to the model and checks the
  invariants. The model's errors, the scoreboard's and the node models' are counted
  together.
* A watchdog in the test top ends a run that has sent nothing for 20,000 cycles
  while work is open, or that passes 2,000,000 cycles. Open work is a live
  transaction, a victim write the SN has not completed, or an RN request still
  waiting for its first response. The end-of-test drain waits for the same, so
  the memory compare never races a victim write.

Reference model
===============

The model applies each transaction's pass as one step, in acceptance order per line,
once the previous transaction on the line has visibly finished. The pass classifies
the SF state (Empty, Self, Shared, Owned, Imprecise), chooses the snoops, the data
source, the responses and the downstream requests from the flow tables, and updates
the SF, SLC and memory images. Each expected message carries the events it must wait
for, so a message that arrives early is reported as early.

* Acceptance is not visible at the port. A request is taken as accepted at the first
  message Home sends for it (or for its line), and as retried on RetryAck. An RN
  sends the next write of an ordered stream only after the previous DBIDRespOrd,
  so the order of DBIDRespOrd is the order of acceptance.
* A write without DWT is placed once its data (or WriteDataCancel) and its last
  snoop response are both in, so dirty snoop data lies under the requester's
  bytes whatever order they arrive in.
* A downstream read ends with its CompData at Home, or with the SnNotice of a DMT
  CompData. Its SN TxnID may be reused from then on.
* Victim choice is not modelled. Once an SLC set has held more valid lines than it
  has ways, each clean line of it is marked as possibly dropped. For such a line the
  model accepts both outcomes: CompData from Home or a memory read, and for dirty
  data placed on it either a merge into the copy or the miss path (allocation or a
  downstream write). A miss-path write may follow the end of its transaction.
* Dirty SLC victims are matched to WriteNoSnpFull requests with QoS zero.
* SF victims are followed from the back-invalidation snoop. Once every target has
  answered, dirty data overwrites a held SLC copy or is expected downstream
  (WriteNoSnpFull or WriteNoSnpPtl, QoS zero). A back-invalidation still open, or
  dirty victim data never written, fails at the end of the test.
* ``MODE`` and ``ALLOC`` are taken when the request arrives at RXREQ. Tests write
  them only while no transaction is live (random threads hold off while one of
  them changes the mode), so this is the value at the pass.
* A reset in mid-traffic drops every message the node models still had queued.
  Lines with a transaction, an SN request or victim data in flight at the reset
  are left out of the memory compare until a full-line write makes them known.
* Data faults are applied per beat: RespErr DERR or NDERR poisons every word of its
  beat, and bad parity on an enabled byte poisons its word while
  ``POISON_POLICY.parity_poison`` is set (RXDAT and SN RXDAT).
* DWT data is taken as the SN stored it, after its parity check.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Where
   * - Opcode, Resp, RespErr, DBID, QoS and NodeIDs of every Home response
     - model, ``observe_txrsp`` and ``observe_txdat``
   * - CompData line, poison and byte enables
     - model, against snoop, SLC and memory images with merges
   * - Snoop opcode, targets, RetToSrc, DoNotGoToSD, TxnID
     - model and checker
   * - Downstream opcode, DoDWT, ReturnNID, ReturnTxnID, TagOp, TxnID at least 64
     - model and checker
   * - Downstream write data and byte enables, parity regenerated
     - model and scoreboard
   * - Exactly one completion per accepted request
     - model: a second completion is unexpected, a missing one fails at the end
   * - No DBID reused before release
     - model, ``bind_dbid``
   * - At most one unique owner, consistent with the SF
     - scoreboard, ``check_ownership`` (SF part waits for the backdoor)
   * - Memory equals the last ordered write, cancelled writes leave it unchanged
     - scoreboard at the end, for every line with no dirty copy at Home
   * - CompCMO and Persist never ahead of data at the point of persistence
     - scoreboard, ``check_persisted`` (the persisted line must equal the model's
       memory image), and model event order
   * - Every injected fault logged with its type, line, source and SN TxnID
     - ``recovery``, ``env.take_record`` over the records read by the poller
   * - Credits granted in RetryAck order, within 64 grants
     - model, ``observe_grant``
   * - Flit only with a credit, at most 15 credits out, receive depth
     - checker, ``a_flit_with_credit``, ``a_credits_bounded``, ``a_receive_depth``
   * - Legal opcodes and fields on TXRSP, TXDAT, TXSNP, SN TXREQ and SN TXDAT
     - checker
   * - Two beats per data message, beat 0 first, nothing between
     - checker and scoreboard
   * - Outputs quiet in reset, APB zero wait states
     - checker

Cover points
============

The checker covers RetryAck, PCrdGrant, a back-invalidation snoop, both TX credits
exhausted, a DWT request, a WriteDataCancel sent downstream and the interrupt.

The covergroup ``jun_coverage::cg_pass`` is sampled at the end of every pass. Its
coverpoints are the flow, the SF class, the SLC state as the pass found it (with a
bin for a clean copy that may have been dropped) and the Home choice (plain,
combined responses, DWT, allocation, write-through, CMO at Home, CMO to memory, Comp
alone). It crosses flow with each of the others, and flow and choice with the SF
class and with the SLC state. The crosses are plain, so bins that no flow can reach
(a read with DWT, for example) stay in the totals. Verilator reports
``get_coverage`` as 0, so coverage is read from the coverage data file of a
``COVERAGE=1`` run.

Tests
=====

Flows and Home choices
----------------------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Covers
     - Checks
   * - ``write_unique_full_miss``
     - WriteUniqueFull on an empty SF, then a ReadOnce of the line
     - responses, data, memory
   * - ``flow_reads``
     - Every read on Empty, Shared or Self, and Owned lines. MakeReadUnique with the
       requester present and absent.
     - snoops, data source, granted state, SF
   * - ``flow_dataless``
     - CleanUnique, MakeUnique, Evict, MakeInvalid
     - snoops, Comp state, SLC invalidation
   * - ``flow_writes``
     - Every Immediate write, on a missing and on a shared line
     - responses, merge, downstream writes
   * - ``flow_write_zero``
     - WriteNoSnpZero, WriteUniqueZero
     - no data, zero line read back
   * - ``flow_copy_back``
     - Every CopyBack and CopyBack with CMO from UD, WriteEvictFull from UC,
       WriteEvictOrEvict from SC
     - keep or drop by Resp, CompCMO, Persist
   * - ``flow_cmo``
     - Every dataless CMO on a dirty line, every Immediate write with CMO
     - downstream CMO, persist order
   * - ``mode_sweep``
     - Every value of ``MODE`` (cah_policy 3 once), each over WriteUniqueFull, a
       partial WriteNoSnp with CleanShared, a persist write, WriteEvictOrEvict with
       CAH and CleanSharedPersistSep
     - the choice of each mode field

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Covers
     - Checks
   * - ``cancel_after_snoop``
     - WriteDataCancel on WriteUniquePtl after SnpUnique went to two sharers, and
       after a snoop took dirty data
     - Comp at once, dirty data placed, line value unchanged
   * - ``write_back_race``
     - WriteBackFull racing SnpShared and SnpUnique that took the dirty line (R4)
     - Resp I or SC data dropped, reads see the snooped data
   * - ``evict_or_evict_comp``
     - WriteEvictOrEvict answered with Comp alone, then another RN's ReadUnique
     - CompAck, no snoop before it, no data lost
   * - ``dwt_persist_poison``
     - Poisoned data on DWT WriteNoSnpFullCleanShPerSep, for both ``persist_from_sn``
       and ``pcmo_alone`` values
     - ``data_fault`` logged as DIRECT_DATA, RespErr unchanged, poison read back
   * - ``retry_storm``
     - All RNs in one class with no reservation, three rounds of ``tracker_depth``
       + 64 ReadOnce against an SN slowed to 400 cycles, so the tracker fills and
       64 retries wait (R11, S6)
     - grants in RetryAck order, longest wait against 64 grants and printed, at
       least one RetryAck, ``EVT_RETRIES`` and ``EVT_GRANTS`` equal to the ports'
       counts
   * - ``persist_cancel_dirty_owner``
     - WriteUniqueFullCleanShPerSep cancelled while another RN holds the line dirty,
       for both ``rsp_combined`` and both ``persist_from_sn`` values (R5)
     - snoop data written down once, CMO after it, persisted line equals the dirty
       data, a later read sees it
   * - ``persist_cancel_dirty_slc``
     - WriteUniquePtlCleanShPerSep cancelled on a dirty SLC hit, same four modes (R5)
     - as above, with the SLC copy made clean
   * - ``cancel_allocating_miss``
     - WriteUniqueFull that misses, allocates over a dirty victim and is cancelled
       (R7)
     - victim written down, way undone, later reads return memory
   * - ``copy_back_resp_i_miss``
     - WriteBackFull from UC with ``read_fill`` clear, allocating over a dirty
       victim, data sent with Resp I after a silent drop (R7)
     - way undone, a later read returns memory and not the victim's bytes
   * - ``parity_rxdat``
     - Bad parity on an enabled byte with ``parity_poison`` set and clear, and on a
       byte whose enable is clear
     - word poisoned or not, RespErr of the read, two PARITY records
   * - ``poison_snoop_data``
     - Dirty snoop data with a poisoned word, and with RespErr DERR on one beat
     - poison carried to CompData and kept at Home, two POISON records

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 8 28 64

   * - Case
     - Test
     - State
   * - R1
     - ``random_small``, ``victim_write_fail``
     - Victim choice under live entries is exercised by set conflicts. Not run.
   * - R2
     - ``silent_sn_after_dbid``, ``random`` with silence
     - Not run.
   * - R3
     - ``ordered_stream_set_fill`` with ``mode_sweep`` (DWT on)
     - Not run.
   * - R4
     - ``write_back_race``
     - Sequence also in the model self-test, which passes.
   * - R5
     - ``persist_cancel_dirty_owner``, ``persist_cancel_dirty_slc``
     - Written. Fails on the design, see Status.
   * - R6
     - ``flow_writes`` with ``+backpressure``
     - Not run.
   * - R7
     - ``cancel_allocating_miss``, ``copy_back_resp_i_miss``
     - Written, see Status.
   * - R8
     - none
     - The RN model does not send exclusive accesses yet. The model follows the
       monitor rules.
   * - R9, R10
     - ``latency``, ``bandwidth``
     - Not run.
   * - R11, R12
     - ``retry_storm``, ``silent_sn_after_dbid``
     - Not run.
   * - S1
     - ``sf_double_bit``
     - Written against ``tb_ram_backdoor``. Fails until ``jun_hn`` implements it.
   * - S2
     - ``ordered_stream_set_fill``
     - Twenty ordered WriteUniqueFull to one SLC set, each sent after the previous
       DBIDRespOrd.
   * - S3
     - ``silent_sn_after_dbid``
     - Not run.
   * - S4
     - ``victim_write_fail``
     - Not run.
   * - S5
     - ``dbuf_bit_flip``
     - Needs a write-buffer backdoor in ``jun_hn``. The test fails until then.
   * - S6
     - ``retry_storm``
     - Not run.

Random, reset and targets
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Content
   * - ``random``
     - 2,000 requests from all RNs on 64 lines, opcodes legal for each RN state, with
       cancels, CAH and mode changes between transactions. Seeds 1 to 3, with and
       without ``+backpressure``.
   * - ``random_small``
     - The same on 16 lines.
   * - ``random_carried``
     - As ``random``, without CMOs, Write Zero, WriteDataCancel or mode changes.
       It is the random test of the configurations below.
   * - ``reset_mid_traffic``
     - Reset at a random cycle under random traffic, then a write and a read as soon
       as the init sweep ends.
   * - ``reset_first_cycle``
     - Reset with the slice idle. An APB write in the first cycle after ``rst_n``
       rises and reads during the sweep, requests queued at the mesh before the
       release, ``STATUS`` read back to back until ``init_done``, then an APB write
       in the next access. ``pready`` low up to edge 3 and high after it, no credit
       on any receive channel while ``init_done`` reads 0, ``link_depth`` credits
       on each after it, no flit sent before it, the sweep within its bound. Random
       traffic follows.
   * - ``reset_carried_traffic``
     - Twice a reset at a random cycle under ``random_carried`` traffic, with the
       checks of ``reset_first_cycle``, then clean traffic.
   * - ``latency``
     - Unloaded WriteUniqueFull, SF miss, no DWT, combined. CompDBIDResp within 8
       cycles of the request.
   * - ``bandwidth``
     - Eight RNs alternate MakeUnique and WriteBackFull on 32 lines each held in the
       SLC, up to four requests in flight per RN (``+outstanding=N``), SN at 40
       cycles. Prints the RXDAT beats in the 20,000 cycles from the first RXREQ
       flit (target 18,000), the port counts, the answer time, the event counters
       and the resource they point to. The figure does not decide the result.
   * - ``recovery``
     - 2,000 random requests on 64 lines with faults on about 1% of write data,
       snoop data and SN requests: a poisoned word, bad parity or RespErr DERR on a
       beat, NDERR, DERR or silence from the SN, and bad parity on SN read data.
       SLC single and double bit flips go through ``tb_ram_backdoor``. A background
       poller reads and frees the error records. Every fault needs a matching
       record, every request it hits must end within 4,096 cycles of the later of
       its issue and the fault, and no PROTOCOL or RN_TIMEOUT record may appear.
       The test fails while ``jun_hn`` has no RAM backdoor.

The configurations of ``TOP_CONFIGS`` in the Makefile rebuild the testbench at the
ends of the ranges (defines ``JUN_TB_RN_COUNT``, ``JUN_TB_TRACKER_DEPTH`` and
``JUN_TB_SF_SETS``): 2 RNs, tracker 8 and 64 SF sets, 16 RNs with tracker 8 and 64
SF sets, and 2 RNs with tracker 64 and 4,096 SF sets. Each runs
``write_unique_full_miss``, ``flow_reads``, ``flow_writes``, ``retry_storm``,
``random_carried`` and ``reset_first_cycle`` on seeds 1 to 3 in ``make test``.
Directed tests name RNs modulo ``rn_count``.

Status
======

Seeds 1, 2 and 3 in the simulator of record, on the design as integrated during this
round. The results were the same on all three seeds.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Test
     - Result
     - Cause
   * - ``write_unique_full_miss``, ``latency``, ``evict_or_evict_comp``,
       ``flow_dataless``, ``cancel_after_snoop``, ``write_back_race``,
       ``cancel_allocating_miss``, ``flow_reads``, ``flow_writes``,
       ``copy_back_resp_i_miss``, ``ordered_stream_set_fill``, ``retry_storm``,
       ``bandwidth``
     - pass
     - testbench checks pass
   * - ``bandwidth`` figure
     - below target
     - about 13,400 RXDAT beats in 20,000 cycles, against 18,000
   * - ``victim_write_fail``
     - fail
     - a ReadOnce of a line whose victim write failed twice gets no answer
   * - ``flow_cmo``, ``random``, ``random_small``, ``reset_mid_traffic``
     - fail
     - Comp of CleanShared or CleanSharedPersistSep before the snoop responses or
       the downstream CMO
   * - ``flow_copy_back``, ``mode_sweep``, ``persist_cancel_dirty_owner``,
       ``persist_cancel_dirty_slc``
     - fail
     - responses of writes with a CMO carry RespErr NDERR
   * - ``parity_rxdat``, ``poison_snoop_data``
     - fail
     - poisoned read data with RespErr OK
   * - ``dwt_persist_poison``
     - fail
     - no DWT for a persist write with ``dwt`` set
   * - ``flow_write_zero``
     - fail
     - WriteNoSnpZero and ReadNoSnp to the SN that match no transaction
   * - ``silent_sn_after_dbid``
     - fail
     - the slice does not end the wait on a silent SN within 20,000 cycles
   * - ``recovery``, ``sf_double_bit``, ``dbuf_bit_flip``
     - fail
     - need a RAM or write-buffer backdoor in ``jun_hn``

Not yet covered
===============

* ``IRQ_STATUS`` and ``irq_err`` are not checked against the injected faults.
* The recovery run does not time requests hit by faulty snoop data, because the
  snooped RN does not know the request that caused the snoop.
* Write buffer bit flips (``dbuf_bit_flip``) need an entry index from the design
  and are not written beyond the hook.
* The RN model sends no exclusive accesses, TagOp Match writes, ordered reads or
  WriteNoSnp forms on snoopable lines outside the directed tests.
* The SF check of ``check_ownership`` and the tests ``sf_double_bit`` and
  ``dbuf_bit_flip`` need a backdoor into ``jun_hn``.
