#########
Test plan
#########

The slice is verified at its ports against one transaction-level reference model
(``jun_ref_model``), written from the interface specification and its flows. The
testbench in ``dv/top`` holds the RN, SN and mesh models, the scoreboard, and a
checker module of concurrent assertions bound to ``jun_hn``. One test runs per
simulation, chosen with ``+test=NAME`` and seeded with ``+seed=N``. A run prints
``TEST PASSED`` only when every check passed and at least one ran.

The state of each top-level test below is its place in the Makefile. Tests in
``TOP_PASSING`` run on seeds 1 to 3 in ``make test`` and decide its result. Tests in
``TOP_KNOWN_FAIL`` run on seeds 1 to 3 and are reported without deciding it. The reference
model passes its own self-test (``tb_ref_model``, run as the unit test
``ref_model``) on sequences worked out by hand from the specification.

Environment
===========

* The mesh model gives credits on the three Home TX channels, withholding them at
  random with ``+backpressure``, and sends on the RX channels only against credits
  that Home returned. It carries the direct RN and SN messages (DWT data, the SN's
  DBIDResp, Persist, TagMatch and DMT CompData) with a delay of up to 16 cycles.
* Each RN has its own request queue in front of RXREQ. A request re-sent with a
  granted credit is placed at the head of its RN's queue, ahead of the RN's new
  requests, as a requester should do under Protocol-credit retry in the flows.
  RXREQ takes the oldest of the queue heads each cycle Home has given a credit, so
  no RN is starved and the order of new requests across RNs is their arrival order.
* Each RN model keeps its lines in I, SC, UC, UCE, UD or UDP, answers snoops from
  the state it holds when the snoop arrives, and picks among the legal responses at
  random. It sends exclusive loads and stores with an LPID when a test asks for them. It chooses WriteDataCancel, CAH, separate or combined CompAck, ExpCompAck
  and the QoS class per request, and re-sends a retried request after its PCrdGrant,
  oldest first for each class. A write with TagOp Match completes only after exactly
  one TagMatch, from the SN or from Home, and the RN flags any TagMatch beyond it.
* The RN model sends traffic outside the protocol only in one mode, which
  ``snoop_data_extra`` and ``poisoned_copy_clean_snoop_cmo`` set for the next snoop
  of a line (``tb_bad_snoop``). The RN
  then answers with clean data although RetToSrc is clear, claims dirty data from an
  SC copy, sends the two beats of its data message apart so other messages come
  between them, or sends its data message a second time with other bytes. A test
  can also ask for a legal answer held a fixed number of cycles.
* The SN model holds memory, a poison bit per word and a point of persistence. It
  answers within 4 to 40 cycles (fixed 40 cycles for the bandwidth run), chooses
  separate or combined responses, sends SnNotice with every direct message, checks
  parity on direct data and sets ``data_fault``, and injects NDERR, DERR and silence
  (all or nothing) by percentage. A test can ask it to answer the next write of a
  line with DBIDResp and then Comp at once, ahead of Home's data.
  (all or nothing) by percentage. It keeps a record of every write whose data
  arrived, with the request's TagOp, return IDs and the tags of each beat.
* ``tb_ram_backdoor`` reads, writes and flips bits in every RAM of ``jun_hn`` (SF,
  both tag copies, SLC data and dbuf) through the wrappers' simulation backdoor.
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
  has ways, each clean line of it is marked as possibly dropped. A line counts from
  the pass that allocates it, not from its fill data. A line whose request has
  arrived but has not yet passed in the model counts too, because the slice may
  already have passed it and taken a way (a request with AllowRetry set passes in
  the model only once a message shows that it was accepted). For such a line the
  model accepts both outcomes: CompData from Home or a memory read, and for dirty
  data placed on it either a merge into the copy or the miss path (allocation or a
  downstream write, which for a write with a CMO to memory carries the written
  bytes only). A miss-path write may follow the end of its transaction. The line's
  next request then passes after that write's Comp, or once a message shows its
  pass, which rules the write out. A full line written by Home at that point may
  also be a waiting CMO writing the placed copy down, so the line is left as a clean
  copy that may be gone. A line with no SLC copy has no miss path.
* Dirty SLC victims are matched to WriteNoSnpFull requests with QoS zero. In a set
  that has held more valid lines than it has ways, a request to a dirty line is
  passed only on evidence (a message for it or its line). Once the line's eviction
  write has gone out, a request that waits or arrives later passes after that
  write's Comp, and the line is left as a clean copy that may be gone, because a
  waiting CMO that writes the same data would leave one.
* A test ends once the slice has been idle for 50 cycles, so a dirty victim written
  after the last completion is answered before the memory compare.
* SF victims are followed from the back-invalidation snoop. Once every target has
  answered, dirty data overwrites a held SLC copy or is expected downstream
  (WriteNoSnpFull or WriteNoSnpPtl, QoS zero). A back-invalidation still open, or
  dirty victim data never written, fails at the end of the test. When the SLC copy
  may be gone, the line stays in the victim buffer, and its next request passes
  after the downstream write's Comp, or once a message shows its pass, which rules
  the write out. A full line written while a request waits may also be a waiting
  CMO writing down the copy the data hit, so the line is left as a clean copy that
  may be gone.
* A failed write of Home's data keeps holding the line's next request, which waits
  for the reissue's Comp. The same holds for a request that arrives after a victim
  write failed. After a second failure the request may pass at once, because the
  put-back pass that parks the line shows at no port. It then must read the line
  poisoned (or from memory where the line may have been dropped).
* SF victim choice is not modelled either. A request accepted before its pass (one
  re-sent with a credit, or an ordered write) can see its line become the victim of
  another line's pass, and it then passes after the back-invalidation. Once an SF
  set has held as many lines as it has ways, or has sent a back-invalidation, a
  request to a line that an RN holds there is passed only on evidence.
* ``MODE`` and ``ALLOC`` are taken when the request arrives at RXREQ. Tests write
  them only while no transaction is live (random threads hold off while one of
  them changes the mode), so this is the value at the pass.
* A reset in mid-traffic drops every message the node models still had queued.
  Lines with a transaction, an SN request or victim data in flight at the reset
  are left out of the memory compare until a full-line write makes them known.
* Data faults are applied per beat: RespErr DERR or NDERR poisons every word of its
  beat that has an enabled byte, and bad parity on an enabled byte poisons its word while
  ``POISON_POLICY.parity_poison`` is set (RXDAT and SN RXDAT).
* DWT data is taken as the SN stored it, after its parity check.
* A snoop response is judged against the table of snoop responses for the snoop's
  opcode and RetToSrc, over every RN state. Clean data in a response that the table
  does not allow is not kept, and dirty data always is. A second response from one
  RN is not counted.
* When the SN goes silent on a request whose Persist it was to send (or on the
  DWT write before such a CMO) and no Persist notice came, the model expects
  Persist from Home.
* A Write Zero to device memory or with EWA clear invalidates the SLC copy and goes
  downstream as WriteNoSnpZero. With EWA clear its Comp waits for the SN's Comp, so
  it gets DBIDResp then Comp under ``rsp_combined``. With EWA set the Comp of a Write
  Zero that goes downstream waits only for the snoops, and carries the SN's mapped
  error when that came first.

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
     - scoreboard, ``check_quiet_line`` on each line once no transaction, RN
       request or snoop of it has been live for 32 cycles, and on every quiet line
       an RN holds once in 1,024 cycles. It reads the SF rows through the RAM
       backdoor. A line the SF does not hold fails only if no back-invalidation of it
       has gone out within 8,192 cycles, because it may wait in the victim buffer.
       Sets marked imprecise and sets whose SF rows a test flipped are skipped.
       ``check_ownership`` checks every held line once the slice is idle and at the
       end.
   * - Memory equals the last ordered write, cancelled writes leave it unchanged
     - scoreboard at the end, for every line with no dirty copy at Home
   * - CompCMO and Persist never ahead of data at the point of persistence
     - scoreboard, ``check_persisted`` for Persist and CompPersist and for the Comp
       of CleanSharedPersist (the SN's persisted copy must equal the model's memory
       image), ``check_cmo_persisted`` for CompCMO (SN memory), and model event order
   * - Every standalone CMO and every write or CopyBack with a CMO sent
     - ``random``, ``check_cmo_mix`` over the requests seen on RXREQ
   * - Every injected fault logged with its type, line, source and SN TxnID
     - ``recovery``, ``env.take_record`` over the records read by the poller
   * - Credits granted in RetryAck order, within 64 grants
     - model, ``observe_grant``, and ``grant_within_queue_depth`` in
       ``jun_rxreq_retry`` for every retry that enters the queue directly
   * - Flit only with a credit, at most 15 credits out, receive depth
     - checker, ``a_flit_with_credit``, ``a_credits_bounded``, ``a_receive_depth``
   * - Legal opcodes and fields on TXRSP, TXDAT, TXSNP, SN TXREQ and SN TXDAT
     - checker
   * - Two beats per data message, beat 0 first, nothing between
     - checker and scoreboard
   * - Outputs quiet in reset, APB zero wait states
     - checker
   * - Every APB access phase after a setup phase with the same address (the
       testbench's own driving)
     - checker, ``a_apb_stable``, ``a_apb_setup_first``
   * - A ready tracker entry picked within 48 x *G* cycles (Pick wait in the
       interface specification)
     - ``jun_tb_pick_wait``, bound to ``jun_pocq_pick`` in every top-level run.
       *G* is the number of groups of eight that held a requester in any cycle
       of the wait. A failure counts as a test error. It prints the longest wait
       at the end. In ``random_tracker_pressure`` on seeds 1 to 3 the longest
       waits were 9, 5 and 5 cycles, against bounds of 144, 240 and 192 cycles.
   * - At the SLC data request port, no requester enters a bank twice while another
       waits for that bank, so at most 71 grants go into the bank ahead of it
       (microarchitecture, SLC data request port)
     - ``jun_tb_slc_wait``, bound to ``jun_wflow_down`` in every top-level run. A
       failure counts as a test error. It prints the longest wait and the most
       grants into a bank ahead of one requester at the end. ``jun_wflow_down``
       asserts the 71-grant bound itself.

Cover points
============

The checker covers RetryAck, PCrdGrant, a back-invalidation snoop, both TX credits
exhausted, a DWT request, a WriteDataCancel sent downstream and the interrupt
(``c_retry``, ``c_grant``, ``c_back_invalidation``, ``c_tx_stall``, ``c_dwt``,
``c_cancel_down``, ``c_irq``).

The covergroup ``jun_coverage::cg_pass`` is sampled once per pass, at its end. Its
coverpoints are the flow, the SF class, the SLC state as the pass found it (with a
bin for a clean copy that may have been dropped) and the Home choice (plain,
combined responses, DWT, allocation, write-through, CMO at Home, CMO to memory, Comp
alone). It crosses flow with each of the others, and flow and choice with the SF
class and with the SLC state.

The model reports the choices. Allocation is a read, write or Write Zero that
allocates on a known SLC miss, or a CopyBack whose pass takes a way for the full
line of the named owner, which the data's Resp later fills or undoes. A read that
would fill a clean copy that may have been dropped is sampled when it finishes
instead, because only the design's memory read, or its absence, shows whether it
allocated. So is a read of a poisoned line that the model is unsure was parked or
dropped at its put-back. If the design reads memory for it, the line was dropped,
and the pass is counted against an invalid SLC line.

Four smaller covergroups go with ``cg_pass``. ``cg_exclusive``
crosses the opcode of an exclusive access with its outcome (load, passing store,
failing store), and ``cg_snoop`` crosses each snoop type with the data its answer
carried and with its Resp. The crosses are plain, and the bins that no flow can
reach (a read with DWT, for example) are taken out by the exclusions below.
``cg_copy_back_fill`` is sampled when the data of a CopyBack that took a way at its
pass arrives, and counts the way filled clean (Resp UC or SC), filled dirty (UD_PD)
or undone (I). ``cg_ordered_read`` crosses the opcode of an ordered ReadNoSnp or
ReadOnce with its SLC outcome (hit, fill, miss without a fill). A read on a clean
copy that may have been dropped and that does not fill is not sampled there,
because no message shows whether it hit.

Verilator counts all of these in the coverage run below, the cover properties as
user points and the covergroups bin by bin, in the same data files as the line
points. The simulator counts none of them for the figures. Verilator reports
``get_coverage`` as 0, so the figures come from the data files only.

Code coverage
=============

``make coverage`` builds ``tb_jun_hn`` and the unit tests of its list in Verilator
with ``COVERAGE=1`` under ``build/coverage``, runs each test once on seed 1, merges
their data files with ``verilator_coverage`` and prints lines, branches and cover
points, for the whole of ``rtl/`` and per unit. ``dv/coverage/summary.py`` does the
merge and the count. It fails when any of these holds:

* a run of the list fails, or a figure cannot be computed,
* a unit is under 90% of its lines or under 90% of its branches,
* a cover property was never hit,
* a covergroup bin was never hit and no exclusion names it.

It also writes ``uncovered.txt`` (uncovered line runs, largest first, and every
branch never taken), ``excluded.txt``, ``bins_missed.txt`` and one file of bin counts
per covergroup, with the excluded bins marked, into ``build/coverage``.

We count what ``--coverage-line`` instruments:

* A line is a source line of a statement that Verilator places in a block point.
  It is covered when a block holding it ran at least once.
* A branch is one arm of a decision. Each arm of an ``if`` and ``else if`` chain
  and its ``else`` is a branch, and an ``if`` without ``else`` has an implicit
  ``else`` arm. Each case item is a branch (no arm is added for a missing
  ``default``), and so is each side of a ``?:`` operator.
* Points of one source line count once, whatever the instance or parameter set,
  so a line of ``jun_fifo`` is covered when any FIFO ran it.
* Expression and toggle coverage are not counted.

A unit is the lint set whose file list names the file (``rtl/<set>.f``). Files of
``rtl/common`` and ``jun_pkg`` count under ``common``, and the buffer queue, offer
and lookup check files, which both ``sf`` and ``slc_tag`` list, count once under
``sf/slc_tag``. Testbench files are never counted.

Each exclusion is a line of ``dv/coverage/exclusions`` with its reason. The
regions that synthesis never reads (``ifndef SYNTHESIS``, which hold the assertions
and the RAM backdoor), the RAM backdoor include, the simulation models of the ASAP7
macros in ``rtl/common/sim``, and the constant functions that size the RAM tiling
and the SECDED tables at elaboration are left out. Nothing else of the RTL is.

A covergroup exclusion names the bins by a pattern over their Verilator names (for
example ``x_flow_choice_sf.read_x_dwt_x_empty``). The script fails when a pattern
names no bin or names a bin that was hit, so an exclusion cannot hide a reachable
bin once a test reaches it. The bins of ``cg_pass`` excluded today are those that
no legal flow reaches:

* combined responses outside the Immediate and Write Zero flows, DWT outside the
  Immediate flow, write-through outside the Immediate and Write Zero flows, a CMO
  choice on a read or a Write Zero, and Comp alone outside CopyBack
* dataless and CopyBack passes with the SF not read, and dataless allocation
* DWT with the SF Owned or Imprecise or the SLC copy dirty or poisoned
* allocation on an SLC hit, and a read fill with the SF Owned or Imprecise
* CopyBack allocation with any SF class but Self, because only the named owner's
  data allocates and the owner is then the only RN present

One group is reachable but cannot be observed. A write, Write Zero or CopyBack
that allocates over a clean copy that may have been dropped sends the same messages
and leaves the same SLC state as one that hits the copy, so the model reports
allocation on a known miss only, and these three bins are excluded with that reason.
Together the exclusions take 263 of the 559 bins of ``cg_pass``.

In ``cg_exclusive`` a load never passes or fails and a store is never a load (13 of
35 bins excluded), and in ``cg_snoop`` the responses that the snoop response table
of the flows specification does not accept are excluded (17 of 89).

Some logic is in no figure, because Verilator gives it no point:

* A continuous assignment has no line point. Only a ``?:`` inside it gives branch
  points.
* The functions of ``jun_pkg`` carry no points.

Coverage run
------------

``make coverage`` builds ``tb_jun_hn`` and the unit tests of ``COVERAGE_UNITS`` with
``COVERAGE=1``, runs every test of ``COVERAGE_TOP_TESTS`` (every test of
``TOP_PASSING`` but ``mode_sweep``, which needs over ten minutes of CPU in a
Verilator build) and every unit test of ``COVERAGE_UNITS`` in Verilator on seed 1,
and merges the counts with ``dv/coverage/summary.py``. A run that fails, a unit
under 90% of lines or branches, or a bin neither hit nor excluded fails the target.

The coverage step of ``.ci/run`` on the release commit passed all 162 runs and
gave:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - common
     - 147 of 149 (98.7%)
     - 71 of 73 (97.3%)
   * - dbuf
     - 484 of 493 (98.2%)
     - 142 of 149 (95.3%)
   * - jun_hn
     - 190 of 192 (99.0%)
     - 76 of 78 (97.4%)
   * - pass
     - 380 of 387 (98.2%)
     - 208 of 222 (93.7%)
   * - pocq
     - 323 of 323 (100%)
     - 129 of 129 (100%)
   * - ras
     - 225 of 226 (99.6%)
     - 70 of 76 (92.1%)
   * - regs
     - 107 of 108 (99.1%)
     - 56 of 57 (98.2%)
   * - rxreq
     - 320 of 324 (98.8%)
     - 127 of 127 (100%)
   * - sf
     - 144 of 145 (99.3%)
     - 49 of 51 (96.1%)
   * - sf/slc_tag
     - 34 of 34 (100%)
     - 14 of 14 (100%)
   * - slc_data
     - 261 of 261 (100%)
     - 141 of 144 (97.9%)
   * - slc_tag
     - 237 of 238 (99.6%)
     - 105 of 106 (99.1%)
   * - sn
     - 458 of 462 (99.1%)
     - 136 of 138 (98.6%)
   * - snp
     - 261 of 270 (96.7%)
     - 100 of 107 (93.5%)
   * - tx
     - 110 of 110 (100%)
     - 30 of 30 (100%)
   * - wflow
     - 737 of 758 (97.2%)
     - 306 of 320 (95.6%)
   * - All RTL
     - 4,418 of 4,480 (98.6%)
     - 1,760 of 1,821 (96.7%)

Cover points were 410 of 410: the seven cover properties, ``cg_pass`` 296 of 296,
``cg_exclusive`` 22 of 22, ``cg_snoop`` 71 of 71, ``cg_copy_back_fill`` 3 of 3 and
``cg_ordered_read`` 11 of 11.

Run time
--------

The C++ of a Verilator build is split into many files and small functions
(``--output-split``, ``--output-split-cfuncs``), grouped into at most 64 compile
jobs and compiled at ``-O1`` on ``JOBS`` cores. Before, Verilator grouped it into one
file per build job, and one of them compiled alone for more than ten minutes. We
measured with ``JOBS=2`` on a shared machine whose load average stood between 45
and 60 on 8 cores:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Wall time
     - CPU time
   * - Build of ``tb_jun_hn`` with ``COVERAGE=1`` (Verilator 99 s, C++ 790 s)
     - 15.1 min
     - 9.6 min
   * - Build of ``tb_jun_hn`` without coverage, twice
     - 11.8 and 13.1 min
     - 11.3 and 11.7 min
   * - The 72 top-level runs, two at a time
     - 13 min, 2.6 of them on ``bandwidth`` and ``mode_sweep``
     - 20.4 min of run time in all, 132 s at most (``recovery``)
   * - Merge and count
     - 9 s
     - 7 s
   * - ``make coverage`` with every build up to date, so the top-level and unit
       testbenches are only linked again
     - 5.4 min
     -

The coverage build overlapped another build of ours for about ten of its minutes.
From these CPU times we estimate ``make coverage`` at about 10 minutes on 8 idle
cores: about 4 minutes for the top-level build, whose Verilator step runs on one
core, and about 3 minutes for the runs, while the unit builds run beside them. This
was not measured on idle cores.

Tests
=====

Sections named in the tables are those of the flows specification unless marked
(I) for the interface specification. State is P for ``TOP_PASSING`` and KF for
``TOP_KNOWN_FAIL``.

Flows and Home choices
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 12 6

   * - Test
     - Covers
     - Checks
     - Section
     - State
   * - ``write_unique_full_miss``
     - WriteUniqueFull on an empty SF, then a ReadOnce of the line
     - responses, data, memory
     - Immediate Write
     - P
   * - ``flow_reads``
     - Every read on Empty, Shared or Self, and Owned lines. MakeReadUnique with the
       requester present and absent.
     - snoops, data source, granted state, SF
     - Reads
     - P
   * - ``flow_dataless``
     - CleanUnique, MakeUnique, Evict, MakeInvalid
     - snoops, Comp state, SLC invalidation
     - Dataless requests
     - P
   * - ``flow_writes``
     - Every Immediate write, on a missing and on a shared line
     - responses, merge, downstream writes
     - Immediate Write
     - P
   * - ``flow_write_zero``
     - WriteNoSnpZero, WriteUniqueZero
     - no data, zero line read back
     - Write Zero
     - P
   * - ``write_zero_forms``
     - Both forms with EWA set and clear, WriteNoSnpZero to device memory too, each
       on an SLC hit (dirty with an owner for WriteUniqueZero, clean otherwise) and a
       miss, under both ``write_zero`` and both ``rsp_combined`` values
     - write-through, Comp after the SN's Comp with EWA clear, zero line allocated,
       zeros read back
     - Write Zero, Responses and what they wait for
     - P
   * - ``flow_copy_back``
     - Every CopyBack and CopyBack with CMO from UD, WriteEvictFull from UC,
       WriteEvictOrEvict from SC, then every CopyBack form from each state it may be
       sent from, with and without CAH
     - keep or drop by Resp, CompCMO, Persist
     - CopyBack, CopyBack with CMO
     - P
   * - ``flow_cmo``
     - Every dataless CMO on a dirty line, every Immediate write with CMO, then
       the dataless CMOs and the writes with CMO on each SF and SLC state, with and
       without an observer
     - downstream CMO, persist order
     - Dataless requests, Immediate Write with CMO, Immediate Write with Persist CMO
     - P
   * - ``mode_sweep``
     - Every value of ``MODE`` (cah_policy 3 once), each over WriteUniqueFull, a
       partial WriteNoSnp with CleanShared, a persist write, WriteEvictOrEvict with
       CAH and CleanSharedPersistSep, a ReadShared of a line another RN holds dirty,
       WriteNoSnpZero or WriteUniqueZero, and a rotating set of three writes with CMO,
       two CopyBacks with CMO and two dataless CMOs. ``ALLOC`` takes its 64 values in
       turn, one per mode value, and is set back to its reset value at the end.
     - the choice of each mode field and of each allocation group
     - Mode and allocation (I)
     - P
   * - ``imprecise_set_flows``
     - A double-bit flip makes one SF set imprecise. Misses in it then run CleanUnique,
       CleanShared, CleanInvalid, WriteUniqueFull, WriteUniquePtl,
       WriteUniqueFullCleanSh, WriteUniqueZero, and WriteUniqueFull and
       WriteUniqueZero with EWA clear, with combined and separate responses.
     - one SF_UE record, responses, snoops to all other RNs, memory
     - Snoop filter, Write flows
     - P
   * - ``imprecise_make_read_unique``
     - A double-bit flip makes one SF set imprecise. Twice, an RN reads a line of it,
       another RN's CleanInvalid takes the copy, and the first RN sends
       MakeReadUnique, plain and then exclusive after an exclusive ReadShared.
     - one SF_UE record, SnpCleanInvalid to all other RNs, CompData_UC from memory
       with OK and then EXOKAY
     - Reads, Exclusive accesses, Snoop filter errors
     - P
   * - ``imprecise_set_reads``
     - A double-bit flip makes one SF set imprecise. MakeReadUnique from RNs the SF does
       not hold there, plain, as a failing exclusive store and after a CleanInvalid took
       the copy
     - SnpCleanInvalid to all others, then CompData_UC (by DMT for the failing store),
       one SF_UE record
     - Snoop filter, Exclusive accesses
     - P
   * - ``write_through_sf_states``
     - WriteUniqueFull and WriteUniqueZero with EWA clear on lines whose SF state is
       Empty, Self (after a silent eviction), Shared and Owned, and a plain
       WriteUniqueZero from the only sharer
     - responses, snoops, memory
     - Data placement without DWT, Write Zero
     - P
   * - ``tag_write_through``
     - WriteUniqueFull, WriteNoSnpFull and WriteNoSnpPtl with TagOp Transfer, Update
       and Match, each with ``dwt`` clear and set, then a read of the line through
       Home. A WriteNoSnpFull with TagOp Transfer whose first SN write fails with
       NDERR.
     - the SN request carries the requester's TagOp, the SN write data its TagOp and
       the requester's tag and tag_update per beat, one TagMatch from the SN for
       Match, CompData with TagOp Invalid and zero tags, the reissue with TagOp
       Invalid and no tags
     - Data placement without DWT, DWT, Flit formats (I)
     - P
   * - ``tag_copy_back_dropped_snoop_kept``
     - In MODE 0x40 with ``ALLOC`` zero, RN0 takes a snoopable line dirty and RN1
       takes it over with ReadUnique and writes it whole, or reaches UCE and writes
       bytes 8 to 27. RN0 then sends WriteBackFullCleanSh or WriteCleanFullCleanSh with
       TagOp Transfer and tags, each round on its own line.
     - the CopyBack data carries Resp I, every SN request of the line has TagOp
       Invalid, one SN write of RN1's bytes (WriteNoSnpFull, or WriteNoSnpPtl with
       RN1's enables) with TagOp Invalid and zero tag and tag_update, memory holds
       RN1's bytes over the old line
     - CopyBack with CMO, Field encodings (I), SN request table (I)
     - P
   * - ``tag_copy_back_full``
     - RN0 holds a line UD beside a clean SLC copy and sends WriteBackFull with TagOp
       Transfer and tags 0x5A and 0xA5, then the same with TagOp Update, then with
       TagOp Transfer on an SLC miss with ``copy_back`` allocation on. A ReadOnce
       from RN1 follows each.
     - one SN WriteNoSnpFull with the requester's TagOp, data and tags (tag_update
       only with Update), the SN's memory tags, no SLC copy left, so the read goes to
       memory
     - Data placement without DWT, Flit formats (I)
     - P
   * - ``tag_copy_back_dirty_partial``
     - RN0 holds bytes 8 to 23 and 40 to 47 of a line UDP over a dirty SLC copy and
       sends WriteBackPtl with TagOp Transfer, then a ReadOnce from RN1
     - one SN write of the dirty copy with RN0's bytes merged over it, Full or Ptl
       by its bytes, with the requester's TagOp and tags, and no SLC copy left
     - Data placement without DWT, Flit formats (I)
     - P
   * - ``dropped_copy_flows``
     - More clean lines than ways in one SLC set, then CopyBacks (plain, with
       CleanSh and CleanShPerSep, WriteCleanFull, WriteEvictOrEvict with
       CAH_ALWAYS_COMP), dataless CMOs and MakeInvalid, Immediate writes (plain,
       with CMO, write-through) and Write Zero, each on a copy that a victim choice
       may have dropped, with combined responses, separate responses and DWT
     - responses and data sources, both outcomes accepted where the copy may be
       gone, memory
     - SLC allocation
     - P
   * - ``poisoned_line_flows``
     - Dirty victim writes that fail twice park lines poisoned, then one flow on
       each poisoned line: three CopyBacks, CleanShared, CleanSharedPersistSep,
       MakeInvalid, WriteUniqueZero combined and separate, WriteNoSnpZero and
       WriteUniqueFull with EWA clear, WriteUniquePtl, WriteUniqueFullCleanSh,
       WriteNoSnpFullCleanShPerSep, and WriteEvictOrEvict under CAH_ALWAYS_COMP
       from an RN that read the line
     - responses, poison and RespErr of later reads, memory, a poisoned line for
       every flow, one record for each failed reissue, uncontained where a read
       showed the line dropped and deferred where it was parked
     - System level cache, Failed downstream writes, Poisoned SLC lines
     - P
   * - ``poisoned_copy_full_write_cmo``
     - A non-snoopable line parked poisoned by a CleanShared to memory whose write
       and reissue fail, then WriteNoSnpFullCleanSh of the whole line from RN1 and a
       ReadNoSnp from RN2, MODE 0x44
     - the full write ends the poisoned state, so the read returns RN1's data
       unpoisoned with OK. The reference model checks the CompCMO, which carries
       the POISON RespErr because the copy was poisoned at the pass
     - Dataless requests, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_partial_write_cmo``
     - The same set-up, then WriteNoSnpPtlCleanSh, WriteNoSnpPtlCleanShPerSep and
       WriteNoSnpPtlCleanInvPoPA of bytes 16 to 31, each on its own parked line,
       and a ReadNoSnp of each
     - no SN request of the line, the CompCMO or CompPersist carries the POISON
       RespErr of ``RESPERR_MAP``, and the read returns every word poisoned
     - Dataless requests, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_copy_back_cmo``
     - A snoopable line parked poisoned in the same way, which RN1 then reads with
       ReadUnique, writes whole and copies back with WriteBackFullCleanSh, and a
       ReadOnce from RN2
     - the full CopyBack ends the poisoned state, so the read returns RN1's data
       unpoisoned with OK. The reference model checks the CompCMO, which carries
       the POISON RespErr because the copy was poisoned at the pass
     - CopyBack with CMO, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_persist_from_sn``
     - A line parked poisoned in the same way, then CleanSharedPersistSep, and on
       another parked line WriteNoSnpPtlCleanShPerSep of bytes 16 to 31, each in
       MODE 0x54 and 0x14, and a ReadNoSnp of each line
     - the request completes, exactly one Persist or CompPersist (CompPersist with
       ``rsp_combined`` set) comes from Home with the POISON RespErr of
       ``RESPERR_MAP``, the line sees no SN request, and the read returns every word
       poisoned
     - Dataless requests, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_cancelled_write_cmo``
     - A non-snoopable line parked poisoned in the same way, then from RN1
       WriteNoSnpFullCleanSh and WriteNoSnpFullCleanInv in MODE 0x44 and
       WriteNoSnpFullCleanShPerSep in MODE 0x54 and 0x14, each on its own parked line,
       with ``WDOG_TICK`` 4 and ``WDOG_LIMIT`` 40 and the data cancelled with
       WriteDataCancel, and a ReadNoSnp of each line
     - no SN request of the line, Comp with OK, the CompCMO or CompPersist with the
       POISON RespErr of ``RESPERR_MAP``, one Persist or CompPersist from Home with it
       for the persist form, and the read returns every word poisoned with no SN read
     - WriteDataCancel, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_dropped_copy_back_cmo``
     - A snoopable line parked poisoned, with the watchdog set as above, which RN1
       reads into UC with ReadClean and copies back with WriteBackFullCleanSh,
       WriteCleanFullCleanSh or WriteBackFullCleanInv in MODE 0x44, or
       WriteBackFullCleanShPerSep in MODE 0x54, each on its own line, then a ReadOnce
       from RN2 once RN1 holds no copy
     - the CopyBack data carries Resp UC and is dropped, no SN request of the line,
       the CompCMO (one CompPersist from Home for the persist form) carries the POISON
       RespErr, and the read returns every word poisoned with no SN read
     - CopyBack with CMO, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_snoop_full_cmo``
     - A snoopable line parked poisoned, with the watchdog set as above, which RN1
       reads with ReadUnique and writes whole, then from RN2 CleanShared and
       CleanInvalid in MODE 0x44 and CleanSharedPersistSep in MODE 0x54, each on its
       own line, with RN1 answering a sharing snoop with SnpRespData_SC_PD, and a
       ReadOnce from RN3 once RN1 holds no copy
     - the ReadUnique returns every word poisoned, WriteNoSnpFull of RN1's line
       without poison, then the CMO alone once the SN has completed that write, Comp
       with the POISON RespErr, Persist from the SN only, memory holds RN1's line,
       and the read returns it with OK, from the SLC or, after CleanInvalid, from
       memory
     - Dataless requests, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_snoop_partial_cmo``
     - A snoopable line parked poisoned, with the watchdog set as above, RN1 in UCE
       after RN2 took its copy and then in UDP with bytes 8 to 27 written, then from
       RN3 CleanShared and CleanInvalid in MODE 0x44 and CleanSharedPersistSep in
       MODE 0x14, each on its own line, and a ReadOnce from RN4
     - no SN request of the line, Comp with the POISON RespErr, one Persist from
       Home with it for the persist form, and the read returns every word poisoned,
       the words the snoop data covered whole included, with no SN read
     - Dataless requests, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_cancel_snoop_cmo``
     - A snoopable line parked poisoned, with the watchdog set as above, which RN1
       reads with ReadUnique and writes whole, then from RN2 WriteUniqueFullCleanSh
       cancelled and WriteUniquePtlCleanSh of bytes 16 to 31 in MODE 0x44, and
       WriteUniquePtlCleanShPerSep cancelled in MODE 0x54, each on its own line, and a
       ReadOnce from RN3
     - WriteNoSnpFull of RN1's line, with RN2's bytes over it where they were sent,
       then the CMO alone once the SN has completed that write, Comp with OK, CompCMO
       with the POISON RespErr, Persist from the SN only, memory holds the line, and
       the read returns it with OK and no SN read
     - WriteDataCancel, Immediate Write with CMO, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_cancelled_full_write``
     - A non-snoopable line parked poisoned as for ``poisoned_copy_full_write_cmo``,
       in MODE 0x44, then from RN1 a WriteNoSnpFull without CMO cancelled with
       WriteDataCancel, a WriteNoSnpPtl of bytes 16 to 31 cancelled, or a
       WriteNoSnpFull whose data comes, each on its own line, then a CleanShared from
       RN2 and a ReadNoSnp from RN3
     - no SN request during the write and Comp with OK. After a cancelled write, no SN
       request for the CleanShared, its Comp with the POISON RespErr, and the read
       returns every word poisoned. After the full write, WriteNoSnpFull of RN1's line
       then CleanShared alone once the SN has completed that write, Comp with OK,
       memory holds the line, and the read returns it with OK. No SN read.
     - WriteDataCancel, Data placement without DWT, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_cancel_snoop_partial``
     - A snoopable line parked poisoned, with the watchdog set as above, RN1 in UDP
       with bytes 8 to 27 written (set up as for ``poisoned_copy_snoop_partial_cmo``)
       or in UD with the whole line written, then from RN2 a WriteUniqueFull without
       CMO cancelled with WriteDataCancel, in MODE 0x40 and 0x44 for the partial line
       and 0x44 for the full one, each on its own line, then a CleanShared from RN3 in
       MODE 0x44 and a ReadOnce from RN4
     - no SN request during the write, Comp with OK and RN1 left in I. After partial
       snoop data, no SN request for the CleanShared, its Comp with the POISON
       RespErr, and the read returns every word poisoned. After a full line,
       WriteNoSnpFull of RN1's line then CleanShared alone once the SN has completed
       that write, Comp with OK, memory holds the line, and the read returns it with
       OK. No SN read.
     - WriteDataCancel, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_clean_snoop_cmo``
     - A snoopable line parked poisoned, with the watchdog set as above, which RN1
       reads with ReadShared into UC, then from RN2 in MODE 0x44
       WriteUniqueFullCleanSh, WriteUniquePtlCleanSh of bytes 16 to 31, or
       WriteUniqueFullCleanSh cancelled, each on its own line, with RN1 answering the
       SnpUnique with SnpRespData_I through ``tb_bad_snoop``, and a ReadOnce from RN3
     - the ReadShared returns every word poisoned with the POISON RespErr, Comp with
       OK and the CompCMO with the POISON RespErr. After the full write,
       WriteNoSnpFull of RN2's line then CleanShared alone once the SN has completed
       that write, memory holds the line, and the read returns it with OK. After the
       partial or cancelled write, no SN request of the line and the read returns
       every word poisoned. No SN read.
     - Snoop responses, Immediate Write with CMO, Poisoned SLC lines (I)
     - P
   * - ``poisoned_copy_partial_write_snoop``
     - A snoopable line parked poisoned, with the watchdog set as above, RN1 in UD
       with the whole line written or in UDP with bytes 8 to 27 written, then from
       RN2 in MODE 0x40 a WriteUniquePtl of bytes 16 to 31 without CMO, sent or
       cancelled with WriteDataCancel over the full line and sent over the partial
       one, each on its own line, then a ReadOnce from RN3 and a CleanShared from RN4
       in MODE 0x44
     - no SN request during the write, Comp with OK and RN1 left in I. Over the full
       line, the dirty snoop data ends the poisoned state with the write's bytes, if
       any, over it, so the read returns that line with OK, then WriteNoSnpFull of
       it and CleanShared alone once the SN has completed that write, Comp with OK,
       and memory holds the line. Over bytes 8 to 31, the read returns every word
       poisoned, and the CleanShared makes no SN request and gets the POISON
       RespErr. No SN read.
     - Poisoned SLC lines, WriteDataCancel (I)
     - P
   * - ``sf_state_choices``
     - With read fills off, so that every line misses the SLC: WriteUniqueZero
       allocating with the SF Empty, Self, Shared and Owned, WriteUniqueFull
       allocating beside sharers, WriteNoSnpFull allocating, WriteBackFull
       allocating from the owner, WriteUniquePtl and WriteUniqueZero with separate
       responses and WriteUniqueFullCleanSh and WriteUniqueFullCleanShPerSep from
       the only RN present (Self), and WriteEvictOrEvict under CAH_ALWAYS_COMP and
       WriteBackFullCleanSh sent 0 to 3 cycles after another RN's MakeInvalid or
       ReadUnique on the line, so that some pass with the SF Empty or Owned
     - responses, snoops, data of later reads, memory
     - SLC allocation, Write Zero, CopyBack, CopyBack with CMO
     - P
   * - ``imprecise_set_choices``
     - Double-bit flips lose the SF ways of three lines of one set, whose holders
       then send WriteEvictOrEvict (Comp alone), WriteBackFullCleanSh and
       WriteBackFullCleanShPerSep. Misses in the set then run CleanSharedPersistSep,
       WriteUniqueFullCleanShPerSep and an allocating WriteUniqueZero.
     - one SF_UE record per line, responses, snoops to all other RNs, memory
     - Snoop filter errors, CopyBack with CMO, Write Zero
     - P
   * - ``write_unique_self_allocate``
     - With read fills off, WriteUniqueFull and WriteUniqueFullStash allocating
       under write_unique on lines the SF names only the requester for, once as the
       owner of a copy it dropped silently and once as the last sharer after the
       other sharer's Evict, with combined and separate responses
     - the SF and SLC state before each write, responses, no snoop, data of later
       reads from the SLC, memory
     - SLC allocation, Immediate Write
     - P
   * - ``read_shared_self``
     - With read fills off, ReadShared and ReadClean from an RN that dropped its copy
       silently, on lines the SF names only the requester for, once as the named owner
       and once as the last sharer after the other sharer's Evict. Then a
       WriteUniqueFull with combined responses and no allocation from an owner that
       dropped its copy. A ReadUnique from another RN then takes each line
     - no snoop, CompData UC and the RN in UC after each read, responses, memory
     - Read flows, snoop filter
     - P
   * - ``copy_back_clean_fill``
     - With read fills off, clean copies written back by their named owner on SLC
       misses under copy_back: WriteBackFull, WriteEvictFull, WriteCleanFull,
       WriteEvictOrEvict, WriteBackFullCleanSh with its CMO at Home and WriteBackFull
       with CAH, all from UC, and WriteBackFull from an owner that a SnpOnce left in
       SC. Then CleanShared with the observer set on half of the lines, a read of
       every line, and twice as many clean fills of the set as it has ways.
     - owner and SLC state before each CopyBack, the CleanShared sent downstream
       alone, reads served from the SLC, evictions without a write, memory
     - SLC allocation, CopyBack
     - P
   * - ``ordered_read_stream``
     - Ordered ReadNoSnp and ReadOnce (request and endpoint order) on lines with no
       request ahead of them, which hit the SLC, fill it or miss it without a fill,
       first one at a time and then 128 at once from eight RNs against an SN that
       answers in 300 to 400 cycles, with and without read fills, so that the tracker
       fills and entries are taken again as soon as they are freed
     - exactly one ReadReceipt per read, at least one read retried, responses, data
       sources, memory
     - Read and dataless flows, SLC allocation
     - P

Exclusive accesses
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 12 6

   * - Test
     - Covers
     - Checks
     - Section
     - State
   * - ``excl_clean_unique``
     - Exclusive load and CleanUnique with the line shared, a store that fails
       because another agent stored first, the retried pair, and an ordinary store
       of another RN between load and store
     - EXOKAY or OK, Resp, a failing store sets its own entry
     - Exclusive accesses
     - P
   * - ``excl_make_read_unique``
     - Exclusive MakeReadUnique with the requester present and absent, passing and
       failing
     - served as CleanUnique, as ReadShared on a failure when absent, a CMO is no
       store
     - Exclusive accesses
     - P
   * - ``excl_write_no_snp``
     - ReadNoSnp and WriteNoSnp pairs on non-snoopable lines, and a cancelled
       exclusive store
     - pass and fail, cancelled store leaves the line unchanged
     - Exclusive accesses
     - P
   * - ``excl_monitor_full``
     - 33 agents load, so the oldest entry is replaced
     - the first agent fails, its failing store sets an entry again
     - Exclusive accesses
     - P
   * - ``excl_local_load_store``
     - A store after a load that hit the RN's own copy
     - fails once, then passes
     - Exclusive accesses
     - P
   * - ``excl_race``
     - Two RNs race exclusive pairs on one line
     - each stores three times within 32 attempts
     - Exclusive accesses
     - P

Shared lines and races
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 12 6

   * - Test
     - Covers
     - Checks
     - Section
     - State
   * - ``shared_line_flows``
     - Every read and dataless request but the CMOs, from RN0 on a line that others
       hold as two sharers, UC, UD, UCE, UDP, an owner downgraded by SnpOnce, or
       three sharers
     - snoops, data, states left
     - Reads, Dataless requests, Snoops
     - P
   * - ``partial_snoop_read_miss``
     - ReadNotSharedDirty, ReadShared and ReadClean from RN0, each on a line that
       RN1 holds UDP and the SLC does not hold, with read fills off
     - the snoop answer is SnpRespDataPtl_I_PD, memory is read, the snooped bytes go
       down as WriteNoSnpPtl, and memory holds them over its old bytes
     - SLC allocation
     - P
   * - ``partial_snoop_read_once``
     - ReadOnce from RN10 on a line that RN2 holds UDP with bytes 41 to 46, with
       ``ALLOC`` 0x1A and the SLC missing
     - one SN write, WriteNoSnpPtl with only the snooped bytes enabled, memory holds
       them over its old bytes
     - SLC allocation
     - P
   * - ``partial_snoop_poisoned_memory``
     - The same with words 0, 5 and 6 of memory poisoned, and RN2 holding all of
       word 5 and bytes 50 to 52
     - as above, and word 5 reaches memory unpoisoned while words 0 and 6 stay
       poisoned
     - SLC allocation, Poison (I)
     - P
   * - ``partial_snoop_sn_derr``
     - The same as ``partial_snoop_read_once`` with the memory read answered with
       DERR under ``sn_error_poison``
     - as above, and no word of memory is poisoned
     - SLC allocation, Poison (I)
     - P
   * - ``partial_snoop_read_aborted``
     - RN1 holds bytes 30 to 41 UDP with the SLC missing and ``ALLOC`` 0x1A, and
       RN2 reads the line with ReadOnce under ``WDOG_TICK`` 4 and ``WDOG_LIMIT`` 40
       while the SN never answers the memory read
     - CompData with every word poisoned and the SN_TIMEOUT RespErr, one SN_TIMEOUT
       record, then WriteNoSnpPtl with exactly the snooped bytes enabled and no
       poison, and memory holds them over its old bytes
     - SLC allocation, Poison (I)
     - P
   * - ``shared_line_cmo``
     - The same with the CMOs
     - snoops, downstream CMO
     - Dataless requests
     - P
   * - ``requester_held_flows``
     - Every read, dataless request and CMO that RN0 may send while it holds the
       line: SC beside one or two sharers, the owner after a SnpOnce, UC alone, UCE
     - snoops to the others only, granted state, data
     - Reads, Dataless requests
     - P
   * - ``snoop_data_extra``
     - Two sharers answer SnpUnique with clean data, or one with clean data and one
       with dirty data, in both orders and with one message split around the other.
       A second data message for one snoop while the snoop is open, and after it
       closed with the transaction waiting for CompAck.
     - dirty data of the first message kept, one PROTOCOL record (reason 8 or 4) per
       offending message, the request completes, memory and SF after a WriteBackFull
       and a ReadOnce
     - Snoop responses, Error records (I)
     - P
   * - ``copy_back_snoop_race``
     - A CopyBack from RN0 racing RN1's sharing or invalidating read, both orders
     - Resp of the data, read sees the right data
     - Races
     - P
   * - ``copy_back_cmo_race``
     - The same with a CMO in place of the read
     - CMO after the CopyBack's data
     - Races, CopyBack with CMO
     - P
   * - ``evict_snoop_race``
     - Evict racing another RN's ReadShared or ReadUnique, eight variants
     - SF state, a later ReadOnce
     - Races
     - P
   * - ``read_unique_copy_back``
     - A CopyBack accepted ahead of a ReadUnique
     - the read sees the CopyBack's data
     - Same-line serialization
     - P
   * - ``clean_copy_back_snoop_race``
     - WriteCleanFull and its CMO forms with CAH from UC, answered with Comp alone,
       racing another RN's ReadShared, ReadClean or ReadOnce
     - the requester keeps the SC or I state the snoop left, SF invariants
     - CopyBack, Races
     - P
   * - ``ordered_read_receipt``
     - ReadNoSnp and ReadOnce with Order set to request or endpoint order, behind an
       earlier read of the line whose CompAck comes 300 cycles late
     - exactly one ReadReceipt, before that CompAck
     - Read and dataless flows
     - P
   * - ``dmt_late_comp_ack``
     - Reads with DMT and ExpCompAck whose CompAck comes 400 cycles late, then
       another RN's ReadUnique
     - its snoop waits for the CompAck
     - Same-line serialization
     - P
   * - ``sf_victim_slc_meet``
     - Sixteen owners fill one SF set and one SLC set, then sixteen new owners evict
       them with slow CompAcks and snoop answers. Then 16 steered rounds: sixteen
       lines made dirty in turn fill a fresh SF set and its SLC set, a MakeUnique of
       a seventeenth line takes an SF victim, and the SLC pLRU tree (read and
       flipped through the RAM backdoor, it has no check bits) is kept pointed at the
       victim's way while a full write of a line of that SLC set in another SF set
       allocates 0 to 15 cycles after the back-invalidation. Eight RNs write other
       sets meanwhile, to keep the write buffer busy.
     - dirty SF victims meet SLC fills and victims, no data lost. In every round
       whose write met the held way (cover ``slc_victim_held`` on that line), the
       write must not have taken that way (tag row through the backdoor), and at
       least one round must meet it. With the hold removed from the victim choice of
       ``jun_slc_tag`` in a copy of the RTL, each of the 6 rounds that met the held
       way failed on seed 1 while the model saw no data lost, so the tag check is the
       one that catches it.
     - Snoop filter, System level cache
     - P
   * - ``slc_read_held``
     - Four rounds. A line is written whole into the SLC and read by RN1, then RN2's
       ReadOnce hits the SLC while its SnpOnce to RN1 waits up to 300 cycles, and 26
       full writes from RNs 3 to 15 allocate into the same SLC set meanwhile.
     - data checked by the model, and the ``jun_hn`` assertion that no other pass
       writes the tag of an SLC way a passed read still reads. With the read's way
       left out of the held ways in a copy of the RTL, the assertion fires on seeds
       1 to 3 while the model sees no data error.
     - System level cache
     - P
   * - ``back_invalidation_rn_timeout``
     - WDOG_TICK 16 and WDOG_LIMIT 4. Sixteen RNs fill one SF set with ReadShared, and
       a ReadShared of a new line takes a victim whose RN answers the
       back-invalidation after 1,500 cycles. A second set is then evicted with prompt
       answers.
     - exactly one RN_TIMEOUT record (line of the victim, syndrome[7:0] the snoop ID
       64 to 71, syndrome[9:8] 2, severity info, source ``hn_node_id``), IRQ_STATUS
       bit 15 and ``irq_err`` set, no other RN_TIMEOUT or SN_TIMEOUT record, and a
       ReadOnce of the line afterwards
     - Watchdog, Error records
     - P
   * - ``sf_victim_accepted_write``
     - Sixteen RNs fill one SF set with ReadShared, with SLC allocation off. Once a
       ReadShared of a new line has arrived, each line of the set gets an ordered
       WriteUniqueFull from an RN that does not hold it, so the write to the SF
       victim can be accepted with DBIDRespOrd and pass after the
       back-invalidation. Four SF sets in turn, because the RN delays decide
       which comes first. On each of seeds 1 to 3 at least one round had the
       write accepted first. The old model, which passed it at acceptance,
       failed on seed 1.
     - exactly one back-invalidation per set, to the RN the SF held, and the
       writes' snoops, responses and data by the model
     - Snoop filter, Races
     - P
   * - ``tag_write_slot``
     - Sixteen RNs send ReadOnce and WriteUniqueFull to three lines in each of four
       SLC sets of one tag bank
     - data by the model. Covers ``tag_write_waits`` (a tag write waits in the held
       slot while a P0 read has its bank) and ``tag_read_bypass`` (a P2 read takes
       the row from the slot) must both be hit.
     - System level cache
     - P
   * - ``back_invalidation_evict_queue``
     - RN0 holds the line dirty while the SLC holds an older dirty copy, and one read
       evicts it from the SF and one write from the SLC at varying gaps
     - the back-invalidation meets the SLC victim, memory ends with RN0's data
     - Snoop filter, System level cache
     - P
   * - ``persist_copy_back_lost_line``
     - WriteBackFullCleanShPerSep racing another RN's ReadUnique, both orders
     - the persisted line is the CopyBack's dirty data
     - CopyBack with CMO, Races
     - P
   * - ``observed_cmo_cancel``
     - A cancelled write with a CMO under an observer
     - CMO still sent downstream, CompCMO
     - WriteDataCancel
     - P

SLC set pressure
----------------

These tests fill one SLC set past its 16 ways. Each was seen to fail against the
reference model before the model change it was written for, except
``victim_write_after_drain``, which passed with the drain before and after its
change.

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 12 6

   * - Test
     - Covers
     - Checks
     - Section
     - State
   * - ``fill_way_at_pass``
     - A full set of clean lines, a fill whose memory read the SN holds, and a
       MakeInvalid of another line of the set while it waits, then a ReadOnce of
       each line
     - the fill's victim may be any clean line, counted from the fill's pass
     - SLC allocation
     - P
   * - ``dirty_victim_dwt``
     - A set of dirty lines, then one fill and a DWT WriteUniqueFull to every line
       at once
     - the victim's write passes after the eviction's Comp and goes DWT
     - SLC allocation
     - P
   * - ``cmo_write_dropped_copy``
     - WriteUniquePtlCleanShPerSep to every line of a set one line over full of
       clean lines
     - the dropped line goes down with the written bytes only
     - SLC allocation, Write flows
     - P
   * - ``partial_write_dropped_copy``
     - WriteUniquePtl to every line of an over-full clean set, twice, with the
       dirty lines evicted in between and the fill order rotated
     - a downstream write is checked against its own data, not an unused miss
       path of an earlier write
     - SLC allocation
     - P
   * - ``invalidated_dropped_copy``
     - CleanInvalidPoPA, then WriteUniquePtlCleanSh with a ReadNotSharedDirty close
       behind, on every line of an over-full clean set
     - the write goes down and the read misses
     - SLC allocation
     - P
   * - ``read_behind_dropped_copy``
     - WriteUniquePtl to every line of an over-full clean set, each with a
       ReadNotSharedDirty close behind
     - the read behind the dropped line waits for its write to go down and misses
     - SLC allocation, Ordering
     - P
   * - ``full_write_dropped_copy``
     - A set full of clean lines, then WriteUniqueFull to each line with the write
       data up to 200 cycles late, beside ReadOnce fills of 16 new lines of the set
     - a write whose clean copy a fill evicted before its place pass goes down from
       that pass, with ``write_unique`` allocation on, and at least one does
     - SLC allocation
     - P
   * - ``clean_invalid_holds_way``
     - Fifteen clean lines and one dirty line in a set, then CleanInvalidPoPA of the
       dirty line with its write held 300 cycles at the SN and a ReadOnce fill of a
       new line meanwhile, then a ReadOnce of each clean line
     - the CMO keeps its way until its write is done, so the fill evicts a clean
       line and one read goes to the SN, which the model accepts
     - SLC allocation
     - P
   * - ``home_cmo_holds_way``
     - Sixteen dirty lines in a set under ALLOC 0x3F and MODE 0x40, then from RN1 a
       CleanInvalid, a CleanUnique or a CleanShared that reaches Home on the first
       of them, with RN0's snoop answer held 400 cycles, and 16 WriteUniqueFull to
       new lines of the set from four RNs meanwhile
     - at least 15 evictions while the request waits, none of its own line before
       it completes, and a later read returns the line's data
     - Snoop filter, SLC allocation
     - P
   * - ``victim_write_after_drain``
     - A set of dirty lines, then CleanShared on a line only an RN holds dirty, as
       the last request
     - the eviction that the placed snoop data causes is answered before the memory
       compare
     - SLC allocation
     - P
   * - ``write_data_behind_fill``
     - Fifteen dirty lines and one clean line in a set, a WriteUniqueFull to each
       with its data held, and a ReadOnce fill of a new line, with the clean line's
       data let go 0 to 5 cycles after the fill arrives (one set per delay)
     - the fill can evict only the clean copy, and where it passed before the place
       pass, the data goes down with the write's QoS before the fill's ReadNoSnp,
       which the model accepts, and at least one round does
     - SLC allocation
     - P

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 12 6

   * - Test
     - Covers
     - Checks
     - Section
     - State
   * - ``cancel_after_snoop``
     - WriteDataCancel on WriteUniquePtl after SnpUnique went to two sharers, and
       after a snoop took dirty data
     - Comp at once, dirty data placed, line value unchanged
     - WriteDataCancel
     - P
   * - ``write_back_race``
     - WriteBackFull racing SnpShared and SnpUnique that took the dirty line (R4)
     - Resp I or SC data dropped, reads see the snooped data
     - Races
     - P
   * - ``evict_or_evict_comp``
     - WriteEvictOrEvict answered with Comp alone, then another RN's ReadUnique
     - CompAck, no snoop before it, no data lost
     - CopyBack
     - P
   * - ``dwt_persist_poison``
     - Poisoned data on DWT WriteNoSnpFullCleanShPerSep, for both ``persist_from_sn``
       and ``pcmo_alone`` values
     - ``data_fault`` logged as DIRECT_DATA, RespErr unchanged, poison read back
     - DWT, Poison (I)
     - P
   * - ``retry_storm``
     - All RNs in one class with no reservation, three rounds of ``tracker_depth``
       + 64 ReadOnce against an SN slowed to 400 cycles, so the tracker fills and
       64 retries wait (R11, S6)
     - grants in RetryAck order, longest wait against 64 grants, at least one
       RetryAck, ``EVT_RETRIES`` and ``EVT_GRANTS`` equal to the ports' counts
     - Protocol-credit retry
     - P
   * - ``ordered_stream_set_fill``
     - Twenty ordered WriteUniqueFull to one SLC set, each sent after the previous
       DBIDRespOrd (S2, R3)
     - no deadlock, stream order
     - Ordered write streams
     - P
   * - ``persist_cancel_dirty_owner``
     - WriteUniqueFullCleanShPerSep cancelled while another RN holds the line dirty,
       for both ``rsp_combined`` and both ``persist_from_sn`` values (R5)
     - snoop data written down once, CMO after it, persisted line equals the dirty
       data, a later read sees it
     - WriteDataCancel, Immediate Write with Persist CMO
     - P
   * - ``persist_cancel_dirty_slc``
     - WriteUniquePtlCleanShPerSep cancelled on a dirty SLC hit, same four modes (R5)
     - as above, with the SLC copy made clean
     - WriteDataCancel, Immediate Write with Persist CMO
     - P
   * - ``cancel_allocating_miss``
     - WriteUniqueFull that misses, allocates over a dirty victim and is cancelled
       (R7)
     - victim written down, way undone, later reads return memory
     - SLC allocation, WriteDataCancel
     - P
   * - ``copy_back_resp_i_miss``
     - WriteBackFull from UC with ``read_fill`` clear, allocating over a dirty
       victim, data sent with Resp I after a silent drop (R7)
     - way undone, a later read returns memory and not the victim's bytes
     - SLC allocation, CopyBack
     - P

Errors and recovery
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 12 6

   * - Test
     - Covers
     - Checks
     - Section
     - State
   * - ``parity_rxdat``
     - Bad parity on an enabled byte with ``parity_poison`` set and clear, and on a
       byte whose enable is clear
     - word poisoned or not, RespErr of the read, two PARITY records
     - Poison (I)
     - P
   * - ``poison_snoop_data``
     - Dirty snoop data with a poisoned word, and with RespErr DERR on one beat
     - poison carried to CompData and kept at Home, one POISON record a beat
     - Poison (I)
     - P
   * - ``poison_clean_copy_back``
     - A sharing snoop takes the owner's dirty line with a poisoned word ahead of
       its CopyBack (three CopyBack-with-CMO forms and WriteBackFull, ReadClean
       and ReadShared, observer set and clear), so the CopyBack data comes with
       Resp SC
     - the poisoned word reaches memory or stays in the SLC, 32 clean CopyBack
       beats, one POISON record a poisoned beat
     - CopyBack with CMO, Poison (I)
     - P
   * - ``poison_policy``
     - Each of the four ``POISON_POLICY`` values on SN read data with bad parity and
       with DERR
     - PARITY and SN_DERR records, poison as the policy says
     - Error policy (I)
     - P
   * - ``resperr_map``
     - ``RESPERR_MAP`` with every field moved (poison OK, SN NDERR as DERR, SN DERR
       and time-outs as NDERR)
     - RespErr of each completion
     - RespErr of a completion (I)
     - P
   * - ``event_counter_hold``
     - Event counters disabled and cleared, then traffic, then enabled again
     - no count while disabled, counts once enabled
     - Event counters (I)
     - P
   * - ``error_record_fill``
     - One parity fault per line until every error record is full, then one more
     - records filled in order, overflow set in every record
     - Error records (I)
     - P
   * - ``free_entry_messages``
     - Four reads from RN1, then with the slice idle CompAcks from RN1 naming the
       entry of the first read and entries 0, 3 and 63, and write data naming
       entries 5 and 62. Then a CompAck from RN2 naming a live read of RN0 whose
       own CompAck is held 300 cycles
     - PROTOCOL reason 5 with address 0 and the TxnID and channel of each message
       that names a free entry (one or two records for write data), reason 4 with
       the read's line for the live entry, no other record
     - Error records (I)
     - P
   * - ``direct_ack_names_nothing``
     - With the slice idle after a read, CompAcks from RN1 with TxnIDs 100, 133 and
       255, then a read. Then with read fills off a CompAck from RN2 naming the SN
       TxnID of a direct ReadShared of RN0 while the SN holds its CompData.
     - PROTOCOL reason 5 with address 0 and syndrome 0x2564, 0x2585 and 0x25FF for
       the idle CompAcks, reason 4 with the read's line for the live one, both reads
       complete with their data, no other record
     - Error records (I)
     - P
   * - ``sn_comp_before_data``
     - CleanInvalid and CleanShared with MODE 0x44 on a line dirty in the SLC, the
       SN answering Home's write with DBIDResp and then Comp before the data
     - the run ends with no assertion fired in the design, memory holds the line,
       and a later read returns it
     - Immediate Write, Subordinate contract (I)
     - P
   * - ``dbuf_bit_flip``
     - Single and double flips in the buffered data of a WriteNoSnpFull that waits
       for the SN's DBIDResp
     - DBUF_CE or DBUF_UE record, a double flip goes down poisoned
     - Errors, containment and recovery (I)
     - P
   * - ``slc_bit_flip``
     - Single and double flips in the data and in each tag copy of SLC lines
     - SLC_DATA_CE, SLC_DATA_UE or SLC_TAG record with the word, one tag copy
       failed
     - Errors, containment and recovery (I)
     - P
   * - ``scrub_single_bit``, ``scrub_double_bit``
     - A flip in an SLC line with the scrubber on
     - repaired or rewritten poisoned, logged once with address zero, a later read
       logs nothing
     - Watchdog and scrubber (I)
     - P
   * - ``sf_double_bit``
     - A double flip in the SF way of a shared line, then a ReadUnique (S1)
     - SF_UE record, snoops and data as the model expects with the set imprecise
     - Snoop filter errors
     - P
   * - ``silent_sn_after_dbid``
     - The SN sends DBIDResp and its SnNotice for a DWT write, then nothing (R2, S3)
     - Comp alone with the SN_TIMEOUT RespErr, no second DBIDResp
     - Silent subordinate
     - P
   * - ``silent_sn_dwt``
     - A DWT write whose SN says nothing
     - Home sends DBIDResp, takes the data and completes, one SN_TIMEOUT record,
       then a write and a read of the line complete
     - Silent subordinate
     - P
   * - ``tag_match_silent_sn``
     - Writes with TagOp Match under ``WDOG_TICK`` 4 and ``WDOG_LIMIT`` 40 and the
       SN_TIMEOUT field of ``RESPERR_MAP`` at NDERR: WriteNoSnpFull and
       WriteUniqueFull whose SN stays silent, DWT writes silent before and after the
       DBIDResp, then WriteNoSnpFull with and without DWT that the SN answers
     - after an abort one TagMatch from Home with Resp 0b000, TagOp Match and the
       SN_TIMEOUT RespErr, the write completes, one SN_TIMEOUT record, the reissue
       with Home's return IDs and TagOp Invalid and no second TagMatch. One TagMatch
       from the SN and none from Home where the SN answers.
     - Silent subordinate, Flit formats (I)
     - P
   * - ``tag_match_answered_write``
     - WriteNoSnpFull with TagOp Match under ``WDOG_TICK`` 4 and ``WDOG_LIMIT`` 40
       while the SN returns no SN TXDAT credit from a reset until 280 cycles after the
       request, so Home's data is held past the limit. The SN answers at once with
       CompDBIDResp and its TagMatch, then in a second round stays silent.
     - exactly one TagMatch, the SN's, or Home's with Resp 0b000 and the SN_TIMEOUT
       RespErr when the SN stayed silent, CompDBIDResp with OK, one SN_TIMEOUT
       record marked as reissued, the reissue with TagOp Invalid
     - Silent subordinate, Flit formats (I)
     - P
   * - ``silent_sn_dmt``
     - Reads the SN may answer straight to the requester, each hit by a silent SN
     - one SN_TIMEOUT record each, at least one read sent with DMT, responses as
       the model expects
     - Silent subordinate
     - P
   * - ``silent_persist_owed``
     - With Persist from the SN, the SN silent on a plain write whose persist CMO was
       to follow, on a DWT write with the same, and on CleanSharedPersistSep alone
     - Persist from Home with the time-out RespErr, one SN_TIMEOUT record each
     - Silent subordinate
     - P
   * - ``late_dbid_dead_slot``
     - The SN answers a write past the watchdog (R2)
     - write reissued, the late DBIDResp answered with WriteDataCancel
     - Silent subordinate, Failed downstream writes
     - P
   * - ``rn_timeout``
     - Slow RNs past a short watchdog
     - RN_TIMEOUT logged, never aborted, the line goes on
     - Watchdog (I)
     - P
   * - ``rn_timeout_reused_entry``
     - WDOG_TICK 64 and WDOG_LIMIT 2, with the tick restarted each round. In each of
       24 rounds eight ReadUniques end their CompAck waits on one tick boundary. Seven
       hold their CompAcks for 200 cycles, and the eighth, whose entry lies between
       theirs, sends its CompAck 60 to 106 cycles after its data, 2 more each round.
       Eight RNs stream ReadOnce meanwhile, so that a freed entry is given out again
       at once.
     - every RN_TIMEOUT record names one of the eight reads by line and requester,
       with syndrome[9:8] 1, each held read exactly once a round, the eighth at most
       once and in every round from the first one that logs it, which is not the
       first round. No report finds the records full. The testbench covers
       ``rn_timeout_entry_released`` and ``rn_timeout_entry_reused`` must count a
       report taken after its entry was released, and after it was given out again.
     - Watchdog, Error records (I)
     - P
   * - ``victim_write_fail``
     - Dirty SLC victims that fail downstream twice (S4, R1)
     - reissue, line parked poisoned, POISON RespErr on reads until a full write,
       one record per failure with the reissue bits, every way parked once a
       line is dropped
     - Failed downstream writes, Poisoned SLC lines (I)
     - P
   * - ``put_back_race``
     - The ``victim_write_fail`` cascade with six failing writes, repeated on
       fresh sets until a line whose reissue failed ahead of a parked line's is
       dropped
     - each line parked or read from memory, every way parked once a line is
       dropped, records, the race reached
     - Failed downstream writes, Poisoned SLC lines (I)
     - P
   * - ``put_back_queue_full``
     - The ``victim_write_fail`` cascade with eight failing writes, so the
       eviction queue fills with lines waiting for their put-back
     - as ``victim_write_fail``, and every later read answered
     - Failed downstream writes, Poisoned SLC lines (I)
     - P
   * - ``sf_victim_write_silent``
     - A dirty SF victim that misses the SLC, whose downstream write meets a silent
       SN once under a short watchdog
     - one SN_TIMEOUT record on the victim line, the reissue taken, and a read of
       every line of the set answered after it (the victim buffer entry leaves;
       before the fix it kept waiting for a Comp that a resent write never reports)
     - Failed downstream writes, Watchdog (I)
     - P
   * - ``sf_victim_reissue_fail``
     - A dirty SF victim that misses the SLC meets a silent SN, and its reissue is
       answered with NDERR in one round and meets a silent SN again in another
       (S4). A ReadOnce of the victim line is sent while the first write is out
     - exactly the write and one reissue on the line before the ReadOnce ends, the
       ReadOnce after the reissue's NDERR or its time-out and within 4,096 cycles of
       the reissue, its data poisoned in every word with DERR, one record for each
       failure (SN TxnID, reissue bits 01 then 10, deferred), and the line poisoned
       until a full write
     - Failed downstream writes, Poisoned SLC lines (I), Recovery bound (I)
     - P
   * - ``eviction_reissue_fail``
     - As ``sf_victim_reissue_fail`` for a dirty SLC line evicted by a write to a
       full set
     - as ``sf_victim_reissue_fail``
     - Failed downstream writes, Poisoned SLC lines (I), Recovery bound (I)
     - P
   * - ``own_write_fail``
     - A WriteNoSnpFull that Home writes down itself fails twice after OK
     - line parked poisoned, POISON RespErr until a full write
     - Writes after the requester's completion
     - P
   * - ``dirty_victim_parked``
     - One dirty SLC victim whose downstream write fails twice (S4), then a partial
       and a full write to the line
     - line parked poisoned, reads get poison and the mapped RespErr until the full
       write, which clears it
     - Failed downstream writes, Poisoned SLC lines (I)
     - P
   * - ``poison_write_data``
     - WriteUniqueFull, WriteUniquePtl, WriteNoSnpFull and WriteBackFull data with
       poisoned words or RespErr DERR on one beat, some beats without enabled bytes
     - one POISON record per faulty beat with enabled bytes, the poison reaches the
       SN with the data
     - Poison (I), Errors, containment and recovery (I)
     - P
   * - ``direct_data_faults``
     - Bad parity and poison on DWT data sent straight to the SN (R2)
     - DIRECT_DATA record naming the requester, the mapped RespErr in Comp
     - Silent subordinate, Error records (I)
     - P
   * - ``late_dbid_newer_write``
     - A DWT write aborted by the watchdog, a newer write to the line, then the
       first write's late DBIDResp (R2)
     - WriteDataCancel for the late DBIDResp, memory keeps the newer write
     - Silent subordinate
     - P
   * - ``sf_lost_owner_copy_back``
     - An SF double-bit error loses the owner's way, then the owner's WriteBackFull,
       with the SLC holding a copy and without (S1)
     - the CopyBack data replaces the SLC copy or goes downstream, a later read sees it
     - Errors, containment and recovery (I)
     - P
   * - ``silent_sn_after_dbid_messages``
     - The SN sends a direct DBIDResp, then goes silent (S3)
     - no DBIDResp from Home, Comp with the time-out RespErr, one SN_TIMEOUT record
     - Silent subordinate
     - P
   * - ``silent_sn_write_def``
     - WriteNoSnpDef without DWT whose SN is silent before its DBIDResp, with full and
       partial data, and one answered with NDERR after its data
     - reissued as WriteNoSnpPtl when no data went out and as WriteNoSnpFull after a
       full line went out, one record each, reads after them by the model
     - Silent subordinate, Failed downstream writes
     - P
   * - ``write_zero_sn_error``
     - WriteUniqueZero with EWA set on an SLC miss and a snooped copy, whose
       WriteNoSnpZero the SN answers with DERR before and after the Comp, with
       combined and separate responses
     - the mapped DERR only when the SN answered first, one SN_DERR record each
     - Subordinate responses, Write Zero
     - P
   * - ``victim_waits_for_eviction``
     - SF victim passes that meet an eviction-queue entry of their line while the SN
       holds the victim writes 200 cycles
     - at most one replay per pass in the race (EVT_REPLAYS), data by the scoreboard
     - SLC allocation
     - P
   * - ``lost_write_after_comp``
     - A downstream write of Home's own data fails after Comp went with OK
     - reissued once, then parked poisoned
     - Writes after the requester's completion
     - P
   * - ``ram_flip_sweep``
     - SRAM flips in every array at random times on a quiet slice
     - every flip recorded, requests it hits end within 4,096 cycles
     - Recovery bound (I)
     - P
   * - ``recovery``
     - 4,000 random requests on 64 lines with faults on about 1% of write data,
       snoop data and SN requests, and SRAM flips in every array. A background
       poller reads and frees the records. The SN answers with NDERR, DERR or
       silence on every kind of request, WriteNoSnpZero and DWT writes included.
     - every fault recorded. A silent SN wait whose requester already has its
       completion (a Write Zero with EWA set) keeps nothing live at the ports, so
       after the drain each SN_TIMEOUT record still due is read at the last cycle
       it may be missing, 2,048 + 16 cycles after its wait began. A fault hits the
       request it was injected on and every request open on its line at that
       cycle, which covers snoop data and victim writes. Each request hit ends
       within 4,096 cycles of the later of its acceptance and the fault, with
       RespErr OK, EXOKAY, the mapped ``POISON`` value or the mapped value of an
       SN fault that hit it. A request that no fault hit carries DERR or NDERR
       only as the mapped ``POISON`` value after a fault on its line. No PROTOCOL
       or RN_TIMEOUT record.
     - Recovery bound (I), Error records (I), RespErr of a completion (I)
     - P
   * - ``recovery_sn_choices``
     - ``recovery`` with every SN choice the subordinate contract leaves open.
       WriteNoSnpZero is answered with Comp or CompDBIDResp, after an error the
       SN may or may not have written the zeros, and a silent DWT write goes quiet
       before its DBIDResp or after its data.
     - as ``recovery``
     - Recovery bound (I), Subordinate contract (I)
     - P
   * - ``recovery_sf_pressure``
     - ``recovery_sn_choices`` with 2,000 requests on the lines of
       ``random_sf_pressure``. The flipped lines share the SF and SLC sets of the
       traffic, so each SF and tag flip waits for the other threads to stop and the
       slice to go idle, and the test's own request is the first pass to read the
       row. On seed 1 a pass of the set meets a live ReadOnce that snooped the
       owner without writing the SF row, whose way must stay out of victim
       choice. ``jun_hn`` asserts that no passed entry's line enters the SF
       victim buffer.
     - as ``recovery``, and at least one back-invalidation
     - Recovery bound (I)
     - P
   * - ``random_set_flips``
     - ``random_sf_pressure`` traffic of 2,000 requests, with single and double
       flips of SF ways and of one SLC tag copy in turn, made while the traffic
       runs. Each flip falls on a line of its own in one of the traffic's sets, which
       the test then reads. A testbench module logs the pass in P0 at every edge, so
       the test knows the first pass to read the flipped row after the flip, and it
       takes the first write of the row from the RAM backdoor. One SF set is made
       imprecise on the quiet slice first, and the double SF flips stay in it,
       because the reference model classes a request when it is accepted and a set
       that turned imprecise under traffic would change the class of requests
       already accepted.
     - A flip whose row a pass reads first leaves exactly one record on that pass's
       line (SF_CE or SLC_TAG corrected, SF_UE deferred, never both tag copies),
       and the requests open on that line and the read of the flipped line end
       within 4,096 cycles with RespErr OK or EXOKAY. A flip whose row is first
       written by a pass that read it before the flip (three edges before for the
       SF, four to seven for the tags) leaves no record, and so does a tag flip
       whose first reader took the row from the held slot of such a write. Where
       the first tag write may be of a pass from before or after the flip, either
       outcome is taken. No other record is written. Fails unless every kind of flip
       was found by a pass of another line, or when a flip is counted under a name
       other than its kind and outcome.
     - Errors, containment and recovery (I), Recovery bound (I)
     - P
   * - ``register_fields``
     - ``VERSION``, ``CONFIG0`` and ``CONFIG1`` read once, ``IRQ_ENABLE`` written
       with four patterns and read back, every field of the first and last record
       offsets past ``error_records`` read, and a write to one of them
     - the register table values (for the default build 0x080C4010 and
       0x20083020), reserved bits zero, ``pslverr`` and zero data for unmapped
       offsets, no record changed
     - Registers (I)
     - P
   * - ``ce_counters``
     - One single-bit flip each in SLC data, an SLC tag copy and an SF way, then
       eight SLC data faults read in turn with a write to ``CE_COUNT0`` after the
       fourth
     - each counter equal to the corrected records of its type, a write clearing
       only its own register, a count after the clear of at most the faults left
     - Corrected-error counters (I)
     - P
   * - ``resperr_exokay``
     - ``RESPERR_MAP`` with the EXOKAY encoding in the POISON and SN_DERR fields,
       poisoned write data read back, and an SN DERR on a ReadNoSnp
     - read back of the map, RespErr OK on both reads, one SN_DERR record
     - Error policy (I)
     - P
   * - ``watchdog_off``
     - A slow SN (300 cycles) and slow RNs (up to 200 cycles) with ``WDOG_LIMIT``
       0 and tick 1, then with ``WDOG_TICK`` 0 and limit 2,000, then a silent SN
       with tick 0 and limit 64
     - no SN_TIMEOUT or RN_TIMEOUT record in the first two phases, one
       SN_TIMEOUT record in the last
     - Watchdog (I)
     - P
   * - ``late_snoop_rn_timeout``
     - An owner answers SnpUnique for a WriteUniqueFull 600 cycles late, against
       a limit of four 16-cycle ticks
     - one RN_TIMEOUT record on the line, source ``hn_node_id``, awaited message
       2, a tracker entry in bits [7:0], severity info, no SN_TIMEOUT
     - Watchdog (I), Error records (I)
     - P
   * - ``watchdog_burst``
     - Four owners answer snoops 300 cycles late with tick 1 and limit 2, so
       their snoop waits and the write data waits of the same writes end
       together and their reports compete for the records
     - exactly one snoop-response record per line naming ``hn_node_id``, every
       other RN_TIMEOUT record a write data wait of the requester, no overflow
     - Watchdog (I), Error records (I)
     - P
   * - ``rn_wait_logged_once``
     - Tick 16, limit 4, no record freed until the end. A CompAck held 1,000
       cycles, with the limit written to 0 and then to 2 after its wait ended. Two
       ReadUniques of one RN on one line with CompAcks held 300 cycles, another
       RN's ReadUnique between them. Two ReadOnces of a line whose owner answers
       SnpOnce 300 cycles late. Further held CompAcks until every record is
       valid, then one more
     - one CompAck record for the first read, two on the second line, two snoop
       records naming ``hn_node_id`` on the third, one per filler read, none for
       the last, no overflow until the last wait and then ``IRQ_STATUS.overflow``
       and the overflow bit of every record
     - Watchdog (I), Error records (I)
     - P

Random, reset and targets
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 60 12 6

   * - Test
     - Content
     - Section
     - State
   * - ``random``
     - 2,000 requests from all RNs on 64 lines, opcodes legal for each RN state, with
       cancels, CAH, mode changes between transactions, exclusive pairs and
       non-snoopable lines.
     - all flows
     - P
   * - ``random_small``
     - The same on 16 lines.
     - all flows
     - P on seeds 1 and 3, F on seed 2 (see the README's known issues)
   * - ``random_set_pressure``
     - As ``random``, with its 64 lines kept in four SLC sets, so that every set
       evicts. Its lines share SF sets only two by two, so it sends no
       back-invalidation.
     - all flows
     - P
   * - ``random_sf_pressure``
     - As ``random``, with its 64 lines kept in two SF sets (``sf_sets`` lines
       apart), 32 lines to a set of 16 ways, so that the SF victim buffer
       back-invalidates all through the run. At the default build the lines also
       fall in two SLC sets. The run fails if no snoop or back-invalidation went out.
     - all flows
     - P
   * - ``random_tracker_pressure``
     - 3,000 requests on 128 lines from several threads per RN, enough to keep
       ``tracker_depth`` + 32 requests open. Half the requests are in QoS class 0
       and the rest spread over classes 1 to 3. Each ``QOS_RESERVE`` field is drawn
       from 0 to an eighth of the tracker, and the SN answers after 40 to 160
       cycles. Threads of one RN never share a line, and its exclusive pairs and
       non-snoopable requests go one at a time, because the threads share the RN's
       LPIDs. The run fails if no RetryAck, PCrdGrant or snoop is seen, if the
       shared pool of the tracker is never used up, if a grant distance exceeds
       64, or if any CMO opcode is missing from the mix.
     - all flows, QoS reservations (I)
     - P
   * - ``random_tracker_set_pressure``
     - As ``random_tracker_pressure`` with its lines in four SF sets, so that
       back-invalidations and SLC evictions go on beside the retries. It also
       fails if no back-invalidation is seen.
     - all flows
     - P
   * - ``slc_bank_wait``
     - 256 lines of one SLC data bank and 64 of each other bank are written back
       into the SLC. Then four threads per RN read (ReadOnce) and write
       (WriteUniqueFull, one in four) lines of the loaded bank, so its queue is
       full most of the time, and one thread per RN reads lines of the other banks.
       3,000 requests, RN think time zero. No requester may enter a bank twice
       while another waits for it (``jun_tb_slc_wait``), so at most 71 grants go
       into a bank during one wait, and the run must see grants after a full bank
       and at least four grants into a bank during one wait. With the earlier
       single SLC arbiter it failed on seed 1 with 646 checker errors and 208
       grants into the bank during one wait.
     - System level cache
     - P
   * - ``random_carried``
     - As ``random``, without CMOs, Write Zero, WriteDataCancel, mode changes or
       non-snoopable lines. It is the random test of the configurations below.
     - all flows
     - P
   * - ``reset_mid_traffic``
     - Reset at a random cycle under random traffic, then a write and a read as soon
       as the init sweep ends.
     - Reset and initialization (I)
     - P
   * - ``reset_direct_dbid``
     - Eight DWT writes, each cut by a reset whose model reset falls on the edge
       where the SN's direct DBIDResp reaches the writer (fixed SN and direct-path
       latencies). The SN model must never get that write's data. Before the
       testbench took the reset epoch where the answer arrived, every round failed
       with "write data for DBID N with no write waiting".
     - Reset and initialization (I)
     - P
   * - ``reset_first_cycle``
     - Reset with the slice idle. An APB write in the first cycle after ``rst_n``
       rises and reads during the sweep, requests queued at the mesh before the
       release, ``STATUS`` read back to back until ``init_done``, then an APB write
       in the next access. ``pready`` low up to edge 3 and high after it, no credit
       on any receive channel while ``init_done`` reads 0, ``link_depth`` credits
       on each after it, no flit sent before it, the sweep within its bound. Random
       traffic follows.
     - Init sweep (I)
     - P
   * - ``tx_credit_edges``
     - Three resets, each with one lone TXRSP credit seen at edge 1, 2 or 3 and no
       other TXRSP credit until four WriteUniqueFulls have waited 400 cycles. It
       checks the credit seen at that edge alone, no TXRSP flit after the credit of
       edge 1 or 2 and exactly one after that of edge 3, and every write answered
       once the credits come.
     - Link layer (I)
     - P
   * - ``reset_carried_traffic``
     - Twice a reset at a random cycle under ``random_carried`` traffic, with the
       checks of ``reset_first_cycle``, then clean traffic.
     - Reset and initialization (I)
     - P
   * - ``latency``
     - Unloaded WriteUniqueFull, SF miss, no DWT, combined. CompDBIDResp within 8
       cycles of the request.
     - Targets (I)
     - P
   * - ``bandwidth``
     - Eight RNs each work over 64 lines of their own, half of them dirty at a time.
       The warm-up writes back every line once, so the SLC holds all 512. Sixteen
       workers per RN each write back the RN's oldest dirty line with WriteBackFull,
       then take back the line written back longest ago with ReadUnique, which hits
       the SLC and keeps its copy, and store the whole line. Eight requests are in
       flight per RN (``+outstanding=N``), so the 64 together match the tracker. SN
       at 40 cycles. Prints the RXDAT beats of WriteBackFull data in the 20,000
       cycles from the first RXREQ flit, with the SLC hits and misses of the
       WriteBackFull and ReadUnique passes in that window, counted on the pass
       result in the design. Fails under 18,000 beats (0.9 a cycle), on any
       WriteBackFull that misses the SLC after the warm-up, on a count of
       WriteBackFull passes that differs from the WriteBackFulls completed, and on
       any request other than WriteBackFull and ReadUnique in the window. Also
       prints the port counts and the busiest port, the answer and read data times,
       the event counters (idle picks, hazard stalls), the tracker's valid entries
       from its own valid vector, the transactions live at the ports, the SLC data
       request port and bank waits, and the accesses per SLC data bank.
     - Targets (I)
     - P

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 10 48 42

   * - Case
     - Tests
     - State
   * - R1
     - ``random_small``, ``victim_write_fail``, ``sf_victim_slc_meet``
     - P
   * - R2
     - ``silent_sn_after_dbid``, ``silent_sn_dwt``, ``silent_sn_dmt``,
       ``dwt_persist_poison``, ``late_dbid_dead_slot``, ``late_dbid_newer_write``,
       ``direct_data_faults``, ``recovery``
     - P
   * - R3
     - ``ordered_stream_set_fill``, ``mode_sweep``
     - P
   * - R4
     - ``write_back_race``, ``copy_back_snoop_race``
     - P. The sequence is also in the model self-test.
   * - R5
     - ``persist_cancel_dirty_owner``, ``persist_cancel_dirty_slc``
     - P
   * - R6
     - ``flow_writes`` with ``+backpressure``
     - not in the Makefile lists
   * - R7
     - ``cancel_allocating_miss``, ``copy_back_resp_i_miss``
     - P
   * - R8
     - ``excl_clean_unique``, ``excl_make_read_unique``, ``excl_local_load_store``
     - P
   * - R9, R10
     - ``latency``, ``bandwidth``
     - P
   * - R11
     - ``retry_storm``
     - P
   * - R12
     - ``silent_sn_dwt`` (a write and a read of the line after the abort)
     - P
   * - S1
     - ``sf_double_bit``, ``sf_lost_owner_copy_back``
     - P
   * - S2
     - ``ordered_stream_set_fill``
     - P
   * - S3
     - ``silent_sn_after_dbid``, ``silent_sn_after_dbid_messages``
     - P
   * - S4
     - ``victim_write_fail``, ``own_write_fail``, ``lost_write_after_comp``,
       ``dirty_victim_parked``, ``sf_victim_reissue_fail``, ``eviction_reissue_fail``
     - P
   * - S5
     - ``dbuf_bit_flip``
     - P
   * - S6
     - ``retry_storm``
     - P

Coherence and race items
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Tests and how
   * - Reads and dataless requests on a line held in each state (UC, UCE, UD, UDP,
       SC) by other RNs, by the requester, or both
     - ``shared_line_flows`` and ``shared_line_cmo`` (others hold it),
       ``requester_held_flows`` (the requester holds it), ``flow_reads`` and
       ``flow_dataless``. The model checks each snoop's opcode, targets and
       RetToSrc. SD is never held, because every snoop has DoNotGoToSD set, which the
       model and the checker assert on each snoop.
   * - Every snoop type, and SnpResp, SnpRespData and SnpRespDataPtl
     - SnpOnce, SnpClean, SnpNotSharedDirty, SnpShared and SnpUnique in
       ``shared_line_flows``, SnpCleanShared in ``shared_line_cmo``, SnpCleanInvalid
       there and in ``sf_victim_slc_meet`` and ``sf_double_bit``, SnpMakeInvalid in
       ``shared_line_flows`` and ``write_zero_forms``. SnpRespDataPtl comes from the
       UDP holder, clean SnpRespData from the UC and SnpOnce holders.
   * - WriteBackFull, WriteCleanFull and WriteEvictFull racing a sharing or
       invalidating snoop
     - ``copy_back_snoop_race`` (ReadShared, ReadUnique, ReadOnce, MakeInvalid, four
       gaps), ``copy_back_cmo_race``, ``write_back_race``
   * - WriteCleanFull answered with Comp alone after a sharing snoop
     - ``clean_copy_back_snoop_race``
   * - Evict racing a snoop
     - ``evict_snoop_race``
   * - ReadUnique against a CopyBack in flight
     - ``read_unique_copy_back``, and ``copy_back_snoop_race`` in both orders
   * - WriteUniquePtl cancelled after invalidating snoops went out
     - ``cancel_after_snoop``
   * - A direct memory read with ExpCompAck whose CompAck comes late
     - ``dmt_late_comp_ack``. The model expects DMT, because ``read_fill`` is clear,
       and the next snoop only after the CompAck.
   * - Every CMO opcode in the random mix
     - ``random``, where ``check_cmo_mix`` fails the run if any standalone CMO, write
       with CMO or CopyBack with CMO never reached RXREQ. ``random_small`` draws from
       the same lists without the check.
   * - ``mode_sweep`` over the product of the Home choices
     - Its loop writes every ``MODE`` value with ``cah_policy`` 0 to 2, and 3 once,
       on every seed. The allocation register is not swept.
   * - CompCMO and Persist never ahead of data at the point of persistence
     - Scoreboard, see Checks
   * - Snoop data from more than one RN, and a second data message for one snoop
     - ``snoop_data_extra``

Configurations
--------------

The configurations of ``TOP_CONFIGS`` in the Makefile rebuild the testbench at the
ends of the ranges (defines ``JUN_TB_RN_COUNT``, ``JUN_TB_TRACKER_DEPTH`` and
``JUN_TB_SF_SETS``). Directed tests name RNs modulo ``rn_count``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 12 44

   * - Configuration
     - RNs
     - Tracker
     - SF sets
     - Known failing
   * - ``rn2_t8_sf64``
     - 2
     - 8
     - 64
     - ``random_small``, ``random_sf_pressure``
   * - ``rn16_t8_sf64``
     - 16
     - 8
     - 64
     - ``reset_first_cycle``, ``random_carried``, ``random_small``,
       ``random_sf_pressure``
   * - ``rn2_t64_sf4096``
     - 2
     - 64
     - 4,096
     - ``random_small``, ``random_sf_pressure``
   * - ``rn16_t64_sf64``
     - 16
     - 64
     - 64
     - ``recovery_sf_pressure``

Each of the first three configurations runs ``write_unique_full_miss``,
``flow_reads``, ``flow_writes``, ``retry_storm``, ``random_carried``,
``reset_first_cycle``, ``random``, ``random_small``, ``random_sf_pressure`` and
``random_tracker_pressure`` (``TOP_CONFIG_TESTS``) on seeds 1 to 3. The fourth
runs only the pairs of ``TOP_CONFIG_PAIRS``, ``random_sf_pressure`` and
``recovery_sf_pressure``, so that SF set pressure is also run with a full-size
tracker. ``TOP_CONFIG_PAIRS`` also runs ``sf_victim_reissue_fail`` and
``eviction_reissue_fail`` on each of the first three configurations. At 64 SF sets
the lines of ``random_sf_pressure`` are 64 lines apart and spread over eight SLC
sets per SF set, so they press on the SF alone. The pairs of
``TOP_CONFIG_KNOWN_FAIL`` also run on every seed, because they fail on some seeds
only, and do not decide the result.

Soak
----

``make soak`` runs every random test of ``TOP_PASSING`` and the two tests that
reset under random traffic (``SOAK_TESTS``) at the default build on seeds 1 to 20
(``SOAK_SEEDS``). The random tests are ``random``, ``random_small``,
``random_carried``, ``random_set_pressure``, ``random_sf_pressure``,
``random_tracker_pressure``, ``random_tracker_set_pressure``, ``recovery``,
``recovery_sn_choices``, ``recovery_sf_pressure`` and ``random_set_flips``, and
``+transactions=N`` sets each of them to ``SOAK_TRANSACTIONS`` requests. The reset
tests ``reset_mid_traffic`` and ``reset_carried_traffic`` keep their own length.
The soak prints one line per run and a closing count, and fails on any failed run.
It is not part of CI.

Three failures of the first soak were testbench faults:

- ``reset_mid_traffic`` seed 6. The SN's direct DBIDResp reached its writer in the
  time step of the model reset, and the write-data task it starts read the new
  epoch, so the data reached the SN model after the reset. The RN and SN models now
  take the epoch where a message arrives, and drop a snoop answer or CompAck whose
  wait spans a reset. ``reset_direct_dbid`` covers it.
- ``random_tracker_set_pressure`` seed 16. A MakeUnique arrived on a dirty line
  while its SLC set was exactly full. The model passed it at once as a hit, but a
  later request of another line passed first in the slice, allocated and evicted
  the line. The model now passes a request on a dirty line only on evidence once
  the set is full, not only once it is over-full.
- ``random_tracker_set_pressure`` seed 10. A ReadUnique waited behind a
  transaction that held a dirty line of an over-full set. The model marks a dirty
  line as a possible victim only while no pass holds it, and did not look again
  when the ReadUnique became the head, so it passed it as a hit after the line was
  evicted. The set is now counted again when a new head meets a dirty line.

Both seeds fail at the soak's commit with either model change alone and pass with
both. At later commits the RTL timing changes move the traffic, and neither seed
reaches the case. No directed test covers the two model cases yet.

The 260 runs are meant to take about 90 minutes on three jobs. With the machine
loaded by other work, a run of ``random`` took about 30 ms a transaction, so
``SOAK_TRANSACTIONS`` is 2,000, the own length of most of the random tests. The
random tests then gain seeds but not length, and ``recovery``,
``random_tracker_pressure`` and their variants run shorter than in CI. On a quieter
machine a larger value (``make soak SOAK_TRANSACTIONS=N``) lengthens them all.

``make top-verilator`` builds the top-level testbench in Verilator and runs every
test of ``TOP_PASSING`` on seed 1, with every register started from a random value
(``+verilator+rand+reset+2``). The tests of ``TOP_VERILATOR_KNOWN_FAIL`` fail in
Verilator alone. They run too and are reported, but do not decide the target.

In an earlier run, with the list as it then stood, 72 tests passed. ``dbuf_bit_flip``
and ``direct_data_faults`` failed as listed, ``bandwidth`` ran past the 600 s limit
and ``victim_write_fail`` failed, and these two joined the list. ``victim_write_fail``
left it again, as it passed in Verilator on seeds 1 to 3 in a later run.
``dbuf_bit_flip`` and ``direct_data_faults`` failed from a testbench race of the APB
tasks (Verilator failures above), pass in Verilator on seeds 1 to 3 since it was
fixed, and have left the list. ``victim_write_fail`` failed in the simulator too on
seeds 4 and 6 (README, known issues), so its earlier failure was no Verilator fault.

``bandwidth`` did not end in Verilator. Its measurement was over at cycle 30,453, as
in the simulator, but the worker threads went on issuing requests after it. They
poll a stop flag that another process sets, and Verilator hands a join_none process
its own copy of a task's local variable that the process only reads, so the workers
never saw the flag. Flags polled by forked loops are now ``tb_flag`` objects, which
every process reaches through its handle.

Tests also read counts that the cover properties of ``jun_tb_covers`` keep in their
action blocks, and Verilator drops every cover property unless it builds with
``--coverage-user``. The top-level build therefore always has that option. Without
it every such count read 0, so ``tag_write_slot`` and ``sf_victim_slc_meet`` failed
in Verilator on seed 1 and the bandwidth run's tracker occupancy read 0.0.

After both changes we ran every test of ``TOP_PASSING`` on seed 1 on one build, two
at a time, in 22 minutes. Of the 110 tests outside ``TOP_VERILATOR_KNOWN_FAIL``, 109
passed, ``bandwidth`` among them at 0.980 beats a cycle. ``random_tracker_set_pressure``
failed in the reference model at 52,355 ns (an SN ReadNoSnp that matches no
transaction). A build of the sources before these changes fails the same way at the
same time, and the test passes in the simulator on seed 1. It is not traced. The two
listed tests still fail.

A ``make top-verilator`` run with the APB tasks waiting for the setup phase, but
built without ``--coverage-user``, passed 108 of 111 tests. ``sf_victim_slc_meet``
and ``tag_write_slot`` failed there on the dropped cover properties above, and
``random_tracker_set_pressure`` as before.

Unit tests
==========

Every folder of ``dv/unit`` is one test, run by ``make test`` on seeds 1 to 3 and
built in Verilator as well.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - Content
   * - ``dbuf``
     - Random traffic on the data buffer against a byte-level reference model,
       with backdoor single and double flips (S5). The SLC reader reads one beat
       a request (``SLC_LINE_READ`` clear). Both mark ports are driven. The model
       also keeps poison per word beside the byte rule, and the run fails unless
       some merge gives the two different words (Poison, the example of a
       poisoned byte overwritten by a later source). About one RXDAT beat of
       source OWN in ten is sent as DROP, which the model merges nowhere and
       logs, and the run fails unless a DROP beat met a byte the line held.
   * - ``dbuf_line``
     - ``dbuf`` with ``SLC_LINE_READ`` set, as ``jun_hn`` builds it. Each SLC read
       takes line and beat 0 and must return both beats together two cycles later,
       each against the model, with the SECDED reports of both banks. The run
       fails unless line reads were taken within 4 cycles of a write to each beat
       of their line and waited with one pending.
   * - ``fifo``
     - Random traffic on ``jun_fifo`` at three depths against a queue model.
   * - ``link``
     - ``jun_link_tx`` to ``jun_link_rx`` over delayed link wires, against a queue
       model and the credit counts.
   * - ``pocq``
     - The tracker in the default build and two smaller ones under random traffic,
       with pipeline, buffer and sequencer models. Held masks, blocking on buffer
       entries, the direct load and stream readiness (R1, R9, S2).
   * - ``ram``, ``ram_flops``
     - ``jun_ram_sp`` and ``jun_ram_1r1w`` over flops and macro tilings, with port
       traffic and backdoor access, and the same without macros.
   * - ``ref_model``
     - The reference model's self-test on hand-worked sequences.
   * - ``reset_sync``
     - ``jun_reset_sync`` under resets asserted and released at random points of
       the cycle.
   * - ``rr_arb``
     - ``jun_rr_arb`` at three sizes against a pointer model and for fairness.
   * - ``rxreq``
     - Request ingress, retry and credit grant order with the tracker full (R11,
       S6), and the exclusive monitor against a model, random and directed.
   * - ``secded``
     - ``jun_secded_enc`` and ``jun_secded_dec`` at four widths against a reference
       code and syndrome table.
   * - ``slc_scrub``
     - The scrubber of the SLC data array with planted bit flips: found, repaired or
       poisoned, and reported.
   * - ``sn``
     - Directed flows through ``jun_sn`` against a scripted subordinate: CMOs alone,
       persist CMOs, combined writes with CMO from Home and with DWT, writes that
       fail once or twice, eviction writes that fail, direct reads released before
       and after completion, a flood of cancels, and write data of an aborted
       write that waits on SN TXDAT while its slot's generation comes round.

Formal
======

``make formal`` runs every SymbiYosys job of ``dv/formal`` (one ``.sby`` file each,
with its harness beside it) and prints one line per job with its mode, engine and
depth. A job passes only when its proof closes, its bounded check finds nothing or
every cover is reached. A counterexample, an undecided proof, a timeout or a run
that cannot start fails the target. The jobs listed in ``FORMAL_KNOWN_FAIL`` of the
Makefile run first and are counted apart, without deciding the target.

Each harness drives the unit's inputs with free values, made legal by the rules of
the neighbouring units, and keeps a shadow model written from the specification.
Yosys takes only immediate assertions, so the properties are written that way in
the harness. The same property is written again as concurrent SVA at the end of
the unit, where the unit and top-level tests run it in the simulator.

The SN jobs are the exception. Their shadow and properties sit in the checker
``jun_tb_sn_slots``, which the harness instantiates and the top-level testbench
binds into ``jun_sn``, so every top-level test runs them in the simulator. The
checker writes each property once as an expression and asserts it as an
immediate assertion for the formal tools and as concurrent SVA for the
simulator.

The harnesses share one small configuration, ``FV_CFG`` in ``fv_cfg_pkg``: two RNs,
8 tracker entries, SF and SLC of 4 sets in 2 banks, one SF victim buffer entry, one
eviction queue entry, a link buffer of 2 and ``init_sets`` 1. The exclusive monitor
job widens it to 4 monitor entries, and the SF victim buffer and eviction queue jobs
widen those buffers to the 8 entries of the default build (``fv_cfg_buffers``).
``jun_pkg`` is read unchanged, so the port arrays keep their 64 slots. ``jun_pocq``
holds the entries past the configured depth at zero, and ``jun_rxreq_retry`` keeps
credits and overflow counts only for the pairs of the configured RNs, so those slots
stay clear, which the helper invariants below include.

The tracker harness drives ``jun_pocq`` with this configuration, so the init sweep
is one pass and ends in cycle 5. The SF victim buffer and the eviction queue are
idle in this job, and the pass outcome comes back in P3 with a free replay bit.
wflow releases only passed entries and asks for at most one second pass between a
pass and the release.

The retry harness drives ``jun_rxreq_retry`` alone, configured for two RNs, with
the grant queue depth (``QUEUE_DEPTH``, 64 in the shipped build) set by the job. One
pair, chosen freely in the reset cycle, is followed, so its properties stand for
every pair. A credit is used only while its pair holds one, as ``jun_rxreq``
checks, and the followed pair is granted only while it holds fewer credits than
the tracker has entries, because ``jun_rxreq`` grants only while an entry is free.
The fairness jobs keep no more retries pending than the queue holds. One RetryAck
of the followed pair, picked freely, is then watched. ``rxreq_retry_fair`` follows
it to the grant of its pair that answers it in RetryAck order, counting the pair's
retries ahead of it. ``rxreq_retry_fair64`` follows its own entry through the queue
to the grant that takes it from the head, which is the same grant because the queue
keeps push order.

The pick harness drives ``jun_pocq_pick`` alone with the shared configuration
widened to the requesters of the default build (``fv_cfg_pick``): 64 tracker
entries, 8 SF victim buffer entries and 8 eviction queue entries, 80 requesters in
10 groups. It follows ``jun_pocq``: a ready entry stays ready until its first pass
is picked, a second pass, SF victim or put-back request is held until granted, a
requester's line changes only while it asks for nothing, and nothing asks before
``init_done``. A direct load of any line may be offered in any cycle. Lines differ
in their two low bits, four sets in two banks. One ready entry, chosen freely in the
reset cycle, is watched, with its wait and the groups that held a requester in any
cycle of the wait.

The reservation harness drives the whole of ``jun_rxreq`` with 8 tracker entries,
two RNs (SrcID 2 is an unknown source), a link buffer of 2 and a grant queue of 4
(``RETRY_QUEUE_DEPTH``). It plays the tracker, which gives the lowest free entry
and releases any live entry with its class, and the RNs, which send ReadNoSnp or
PCrdReturn with a link credit, and a request without retry or a PCrdReturn only
while the pair holds a PCrdGrant. ``QOS_RESERVE`` is chosen freely in the reset
cycle and held, because software writes it only while the slice is idle. An RN
keeps at most 11 retries pending and flits on the link, which keeps the unit's
counts from wrapping. The harness clamps the fields by the rule of QoS
reservations in the interface specification, on its own.

The SN harness drives the whole of ``jun_sn`` with two slots, an eviction queue
of two and link buffers of two. The flow sequencer offers ReadNoSnp (direct or
through Home), WriteNoSnpFull and WriteNoSnpPtl (with or without DWT),
WriteNoSnpZero, CleanShared, CleanSharedPersistSep, WriteNoSnpFullCleanSh and
WriteNoSnpFullCleanShPerSep, from tracker entries 0 to 2 and SF victim line 64, on
four lines, and holds each until it is taken. The eviction queue sends one write
per entry at a time. The subordinate sends any response or read data beat, with
any TxnID, opcode, Resp and RespErr, whenever it holds a credit, and returns up to
two credits on each TX link. Owner releases, watchdog aborts, put-back answers,
the data buffer's ready signals and the poison mode are free. The shadow keeps
each slot's phase (free, out, held for its owner, owing a second attempt,
parked), owner, line, generation, the messages it waits for by the flows
specification, those it has taken, its worst RespErr and its abort, and decides
each report's outcome from them. It follows the events where ``jun_sn`` joins its
parts (a slot opened, a message taken, write data started and sent, an abort
taken, a report made) and checks the unit's outputs and slot table against them.

``sn_resend`` adds a bound on the subordinate's TXREQ credits to the same harness.
It returns one at the latest in the CREDIT-th cycle in which the slice holds none,
CREDIT chosen freely from 1 to 4 in the reset cycle.

In the simulator the checker runs in every top-level test at 32 slots. With it,
``silent_sn_dwt``, ``silent_sn_dmt``, ``silent_sn_after_dbid``,
``victim_write_fail``, ``recovery_sn_choices``, ``flow_writes``,
``late_dbid_dead_slot``, ``put_back_queue_full`` and ``random_set_pressure`` ran on
seeds 1 to 3 and passed, and each run prints the requests opened, the reports and
the longest report wait (3 cycles at most, in ``recovery_sn_choices`` and
``random_set_pressure``, against the bound of 33).

The SLC port harness drives ``jun_wflow_down`` alone with four data banks, as in
the default build (``fv_cfg_slc_banks``). The port has 72 requesters (64 tracker
entries and 8 SF victim buffer lines) in every configuration, so the job runs at
the unit's shipped size. A requester may raise or drop its request and change its
set, way and write bit in any cycle, except that a requester whose grant was not
taken keeps asking until it is, as in ``jun_wflow``. The ready and the bank room
flags are free, which stands for the eviction reads that win the port in
``jun_hn`` and for any bank service time. The SN request side is idle. Two
requesters, chosen freely in the reset cycle, are watched. The wait of the first
starts in the first cycle of its request and ends when the request drops, is taken
or names another bank, and the harness notes when the second enters that bank
during the wait. One bank, also chosen in the reset cycle, is watched while it
offers a requester and shows room, and each new grant into another bank in that
time passes it over.

The link harness drives ``jun_tx`` at the shared configuration with free response
requests, CompData requests, RetryAcks, snoops and data buffer ready, and plays the
mesh on TXRSP, TXDAT and TXSNP. The mesh gives a credit in any cycle in which it
would then hold at most 15 of the slice's credits, as the link layer of the
interface specification allows. Four receivers run beside it: ``jun_link_rx`` with
the head register, as on RXREQ, and ``jun_link_rx_stage``, as on the other receive
channels, each at a depth of 8 (the default ``link_depth``) and of 15 (the
largest). Their partners send a flit in any cycle in which they hold a credit, and
enable and the pops are free. The TXSNP valid is a free input of ``jun_tx``, so the
proof holds for ``jun_link_tx`` at 15 credits in any unit, SN TXREQ and SN TXDAT
included.

The SF victim harness drives ``jun_sf_victim`` alone. It plays the pass, which
pushes a way with a presence bit set only while an entry is free and never a line
the buffer holds, the snoop engine, which completes only a back-invalidation it
took, the pick, which grants only a requesting entry, and the flow sequencer, which
ends a granted victim pass with a replay (with or without a wait on any eviction
entry) or a release. Each of these may come in any cycle, and the eviction queue's
free pulses are free. The line compare is left idle, because it changes no entry.
One entry, chosen freely in the reset cycle, is watched, and five wait bounds of
its neighbours, each chosen freely from 1 to 8 cycles in the reset cycle, are
assumed:

* TAKE: the snoop engine takes an offered back-invalidation, of any entry, in the
  TAKE-th cycle of the offer at the latest.
* RESPOND: the last snoop response of the watched entry comes within RESPOND cycles
  of the take.
* PICK: its pass request is granted within PICK cycles.
* PLACE: its pass is replayed or released within PLACE cycles of the grant.
* EVICT: the eviction entry a replay waits on frees within EVICT cycles, the replay
  cycle counted as the first.

By the flows specification a victim pass replays only while the eviction queue holds
its line, which can happen once in an entry's life, and the harness allows three
replays. The specification bounds some of these waits (Pick wait for tracker
entries, the SN's 512 cycles and the watchdog for an SN write), but neither the
snoop engine's take nor the RNs' snoop responses, so the job proves the entry's
bound as a function of the five.

The eviction queue harness drives ``jun_slc_tag_evict`` alone. Passes push a dirty
victim only while two entries are free, or one for the victim of a put-back pass
that writes its way, and never a line the queue holds. An owner (a tracker entry or
SF victim buffer line that the subordinate requester parked) asks for the put-back
of its line and holds the request until it is answered. The data unit, the
subordinate, the pick and the put-back pass answer only what they took, in any
cycle, and any write may fail. One entry, chosen freely in the reset cycle, is
watched from its push as an eviction. The data unit takes an offered read or cache
write in the READ_TAKE-th cycle at the latest and completes the watched read within
READ cycles, and the subordinate requester takes an offered write in the
WRITE_TAKE-th cycle at the latest and the SN answers the watched write, with or
without an error, within ANSWER cycles of the take, each bound chosen freely from 1
to 8.

Every job but the two cover jobs closes a proof. The jobs
that close by induction (``smtbmc`` with Bitwuzla, one step unless the table gives
more) carry helper invariants on the unit's internal state, named ``h_*`` in the
harness and read by hierarchical name. Each is proved with the property.
``pocq_pick_wait`` assumes the two properties that ``pocq_pick_turn`` proves on the
same harness, and nothing else.

* In the retry and reservation jobs they state that the grant queue holds only
  pairs of configured RNs and its pointers agree with its count, that the pending
  count of each class equals its retries in the queue and the overflow, that the
  per-pair credits add up to the class credits, and that the unit's class counts
  equal the shadow counts, one cycle late for a release.
* In the SN jobs they state that each slot's state, generation, expected and
  received messages, RespErr, abort, put-back and release bits follow the
  shadow and its stored request agrees with what it expects, that the put-back
  request names a parked slot, and that the output queue's pointers agree with
  its count and the beats it and the buffer read hold fit its room. For the write data sequencer they state that it holds at most one
  write of a slot, first beat ahead of last, exactly while it marks the slot in
  flight, and that once an attempt's data has started every beat of the slot is
  of that attempt. ``sn_report_bound`` adds that a Comp waiting for the write's
  data belongs to an unaborted write of Home's data, and that at most one slot
  holds a late Comp event, which goes out within a cycle. ``sn_resend`` adds that
  the harness's TXREQ credits equal the link's credits and the flit on its way, and
  that a slot owing a second attempt has waited at most its bound less the cycles
  to the next credit, or to the one after it while the other slot can still go
  first.
* In the tracker job they state that each entry's valid bit and phase follow the
  shadow and its first pass sits in the pipeline at most once, that an entry with
  an older live entry on its line waits on the youngest of them and only the
  youngest is the line tail, that the same holds for the older writes of a stream
  that have not passed, that age is a strict order on the live entries, and that
  the entries past the configured depth are clear.
* In the fairness jobs they state that the overflow stays empty, the queue count
  equals the retries pending, and the watched RetryAck sits at its place in the
  queue, its place and the grants since it came adding up to less than the queue
  depth.
* In ``slc_port_wait`` they state that each bank's pointer marks the requesters
  above its last grant, that a held grant is the last one made into its bank and
  its fields sit in the port's registers, and that while the watched requester
  waits after the other entered its bank, the bank's order reaches the watched one
  first and the other holds no grant into that bank. For the watched bank they
  state that the bank round robin's pointer marks the banks above its last pick,
  and that the passes so far and the banks still ahead of the watched one add up
  to at most three.
* In ``sf_victim_wait`` and ``slc_evict_wait`` they state that each offer register
  holds an entry of a state it offers and its round robin points past that entry,
  that the harness's entries awaiting an answer are those in the unit's waiting
  states, and that the cycles the watched entry has spent plus what the bounds
  leave of its present state fit its bound. While it waits for an offer, what is
  left is the rest of the present offer and one offer for each round-robin position
  ahead of it, its own included. With no offer made, at most one entry waits for
  the snoop offer or the read offer (the one pushed last cycle), but two can wait
  for the write offer, because a read done and a failed write can make a candidate
  each in one cycle.
* In ``link_credits`` they state that each receiver's count equals the flits the
  harness counts in it, and that the head register is full whenever the tail
  behind it holds a flit.
* In ``slc_evict_store`` they state that each cache write's mask names only
  entries in the read state and is clear while the write is on offer, that with no
  offer made at most one entry is a candidate, and that while the watched write
  waits, the cycles spent and those still needed fit the bound. Those still needed
  are the longest wait of a read in its mask that is not yet on offer and one more
  round of 8 offers and a cycle, or, once none is left, its own wait in the round
  robin.
* In ``pocq_pick_wait`` they state that each round-robin pointer marks the
  requesters above the last one served, that the cycles of the wait are at most
  six per turn served plus those of the present turn, that the turns served are at
  most *G* per visit of the watched entry's group plus the other groups served
  since, which lie between that group and the group pointer, that the visits and
  the members still ahead of the entry in its group are at most seven, and that a
  held turn belongs to a requester ahead of the entry once a turn has been served.

.. list-table::
   :header-rows: 1
   :widths: 16 22 34 12 16

   * - Job
     - Unit and size
     - Property
     - Mode
     - Concurrent twin
   * - ``common``
     - ``jun_fifo`` of depth 3, ``jun_rr_arb`` of 8 requesters
     - The FIFO returns every pushed word once, in push order, and its count and
       flags follow the words it holds. The grant is one-hot within the
       requests, and a requester that holds its request is passed over by at
       most 7 taken grants (7 is reached).
     - prove, PDR
     - ``words_in_order``, ``words_counted``, ``round_robin_fair``
   * - ``rxreq_excl``
     - ``jun_rxreq_excl`` with 4 entries, 4 agents (SrcID 0 or 1, LPID 0 or 1),
       2 lines
     - Load and store classes follow the opcode lists of the flows
       specification. A store passes exactly when its agent's entry holds the
       line, against a reference where a load sets the entry, another agent's
       store clears it, a passing store clears its own and a failing store sets
       its own.
     - prove, PDR
     - ``store_passes_on_own_entry``, ``failing_store_sets_own``
   * - ``rxreq_retry``
     - ``jun_rxreq_retry`` for 2 RNs, queue of 4, up to 12 retries pending
     - A pair is granted only while a retry of it is owed, so no credit goes out
       twice. A class with a retry owed shows pending, and none shows pending
       when nothing is owed. A pair holds a credit exactly while grants exceed
       its uses, and pairs that never retried hold none.
     - prove, induction
     - ``grant_owed``, ``head_is_pending``, ``retries_all_counted``,
       ``credit_in_range``
   * - ``rxreq_retry_fair``
     - ``jun_rxreq_retry`` for 2 RNs, queue of 8, at most 8 retries pending
     - Every owed grant waits in the queue, and a retry gets its credit, the
       grant of its pair that answers it in RetryAck order, within 8 grants, its
       own included.
     - prove, induction
     - ``grant_within_queue_depth``
   * - ``rxreq_retry_fair64``
     - ``jun_rxreq_retry`` for 2 RNs, queue of 64 as shipped, at most 64 retries
       pending
     - Every owed grant waits in the queue, and the queue entry of a RetryAck is
       granted within 64 grants, its own included, and that grant goes to its
       pair. 63 is not enough at a queue of 64 in the same way that 3 is not at a
       queue of 4 (reached at step 8).
     - prove, induction
     - ``grant_within_queue_depth``
   * - ``rxreq_reserve``
     - ``jun_rxreq`` with 8 entries, 2 RNs, link buffer of 2, grant queue of 4
     - The tracker is never asked for an entry it does not have. For every class,
       the larger of what it holds (live entries and PCrdGrants not yet used) and
       its clamped reservation, summed over the classes, never exceeds the
       tracker, so no class finds its reserved entries taken by another.
     - prove, induction
     - ``reserve_kept``
   * - ``pocq_tracker``
     - ``jun_pocq`` with 8 entries, 4 SF and SLC sets in 2 banks, 8 lines
     - An allocation gets the lowest free entry and never a live one. Entries
       leave only by release. A first pass is taken only by a waiting entry and
       carries its line. Two live entries on one line are never both past the
       hazard check, and the one past it is the older. A write of an ordered
       stream (Order 0b10 or 0b11 from one source) starts its first pass only
       after the passes of all older writes of the stream succeeded.
     - prove, induction
     - ``a_entry_by_alloc``, ``a_entry_by_release``, ``a_line_serial``,
       ``a_stream_order``
   * - ``sn_slots``
     - ``jun_sn`` with 2 slots, eviction queue of 2, link buffers of 2
     - A new request takes the lowest free slot under the slot's generation and is
       given that TxnID, and only a slot owing a second attempt sends again. A slot
       is free exactly while the shadow's is, so every slot taken is freed once, at
       its report or at its owner's release, and the free count follows a cycle
       later. A held slot keeps its owner and line. A response or read data beat
       is taken only by a slot waiting for it, under its generation, and each
       message once. Write data starts once an attempt, after the DBID, is read
       from the owner's buffer line and leaves once, and read data is written to
       the owner's line. A report is of a finished slot and reaches its owner with
       the outcome of the specification (completion, eviction completion, first
       failure or park), and a parked line is offered for put-back with its owner
       and line.
     - prove, induction of 4 steps
     - ``a_open_free``, ``a_open_lowest``, ``a_txn_id_given``, ``a_again_owed``,
       ``a_slot_free``, ``a_slot_owner``, ``a_free_count``, ``a_rsp_live``,
       ``a_beat_live``, ``a_send_once``, ``a_sent_once``, ``a_abort_live``,
       ``a_read_own_line``, ``a_fill_own_line``, ``a_report_finished``,
       ``a_report_outcome``, ``a_put_back_parked`` in ``jun_tb_sn_slots``
   * - ``sn_report_bound``
     - as ``sn_slots``
     - The properties above, and a finished request is reported within
       ``sn_slots`` + 1 cycles (3 here), the bound of SN slot report in the
       interface specification.
     - prove, induction of 8 steps
     - ``a_report_bound`` in ``jun_tb_sn_slots``
   * - ``sn_resend``
     - as ``sn_slots``
     - The properties of ``sn_slots``, and a write that a slot owes a second attempt
       is sent again within 2 x (CREDIT + 2) cycles. New requests wait while a
       write is owed, so the lower slot goes first at most once, with its own first
       attempt. The bound is reached.
     - prove, induction of 4 steps
     - none

   * - ``pocq_cover``
     - as ``pocq_tracker``
     - The stimulus fills all 8 entries (step 14), replays a pass (step 10) and
       gives a released entry out again (step 12).
     - cover, depth 15
     - none, the covers show the reach of the tracker stimulus
   * - ``pocq_pick_turn``
     - ``jun_pocq_pick`` with 64 entries, 8 SF victim and 8 eviction entries, 4
       sets in 2 banks
     - A requester that waited with the turn keeps it while it asks, and the
       requester holding the turn is picked within six cycles of taking it.
     - prove, induction of 8 steps
     - ``a_turn_kept``, ``a_turn_hold``
   * - ``pocq_pick_wait``
     - as ``pocq_pick_turn``, so *G* is 1 to 10
     - A ready entry is picked within 48 x *G* cycles of becoming ready, *G*
       counting the groups that held a requester in any cycle of the wait (Pick
       wait in the interface specification).
     - prove, induction
     - ``jun_tb_pick_wait``
   * - ``slc_port_wait``
     - ``jun_wflow_down`` with its 72 requesters and 4 data banks, as shipped
     - A grant is one-hot and goes only to a requester that asks, and a new grant
       only to a bank with room. A grant not taken keeps its request unchanged.
       While a requester waits for a bank, every other requester enters that bank
       at most once, so fewer than 72 grants enter it ahead of the waiting one. A
       bank that offers a requester and shows room is passed over by at most three
       new grants into other banks (3 is reached). Both bounds are those of SLC
       data request port in the microarchitecture.
     - prove, induction
     - ``a_slc_grant_requested``, ``a_slc_grant_has_room``,
       ``a_slc_request_held``, ``a_slc_enter_once``, with the count in
       ``a_slc_wait_bounded``, and ``round_robin_fair`` of the bank round robin
   * - ``slc_port_cover``
     - as ``slc_port_wait``
     - The watched requester waits behind a held grant into its bank, waits on a
       full bank after the other entered it, and sees the other ask for the bank
       again (each at step 2), and it is taken after four grants entered its bank
       ahead of it (step 5).
     - cover, depth 10
     - none, the covers show the reach of the port stimulus
   * - ``link_credits``
     - ``jun_tx`` at the shared configuration with 15 credits a link,
       ``jun_link_rx`` and ``jun_link_rx_stage`` at depths of 8 and 15
     - A flit reaches the mesh only on a credit it gave. A TX count never exceeds
       15 and equals the credits given less the flits sent, so none is lost or
       made. A receiver's partner never holds more than the depth, every flit finds
       room, and each buffer place is a credit owed, a credit on its way, one the
       partner holds or a waiting flit, so at rest the partner holds the whole
       depth. An owed credit goes out in the next cycle while enabled, and none goes
       out before enable.
     - prove, induction
     - ``send_needs_credit``, ``no_credit_overflow`` and ``credits_counted`` in
       ``jun_link_tx``, ``flit_needs_credit``, ``credits_conserved``,
       ``credits_accounted``, ``owed_credit_sent`` and ``credit_after_enable`` in
       ``jun_link_rx``
   * - ``sf_victim_wait``
     - ``jun_sf_victim`` with 8 entries and an eviction queue of 8, as shipped
     - An entry leaves the SF victim buffer within 8 x TAKE + RESPOND + PICK + PLACE
       cycles of its push, its last cycle included, and EVICT - 1 + PICK + PLACE
       more for each replay of its victim pass. The bound is reached, with and
       without a replay.
     - prove, induction
     - ``a_victim_leaves`` in ``jun_tb_victim_wait``
   * - ``slc_evict_wait``
     - ``jun_slc_tag_evict`` with 8 entries, as shipped, in an SLC of 4 sets
     - An entry pushed as an eviction has its read done and each of its writes
       answered within 8 x READ_TAKE + READ + *W* cycles of its push, *W* being
       8 x WRITE_TAKE + 1 + ANSWER for each write sent. A failed write is sent once
       more, so after a second failure the entry asks for its put-back pass and
       no write is sent a third time.
     - prove, induction
     - ``a_evict_answered`` in ``jun_tb_evict_wait``
   * - ``slc_evict_store``
     - ``jun_slc_tag_evict`` with 8 entries, as shipped, in an SLC of 4 sets
     - The put-back cache write of a twice-failed line or an owner's parked line is
       taken within 2 x 8 x *L* + 2 cycles of its pass, where the data unit takes
       each offered read or write within *L* cycles (1 to 8, chosen in the reset
       cycle). The watched entry's read and downstream writes also end within their
       bound, as in ``slc_evict_wait``.
     - prove, induction
     - ``a_store_after_reads`` and ``a_reads_ahead_unread`` for the order, none
       for the bound

The other 18 jobs last passed together in ``make formal JOBS=2``, in 8 minutes 35
seconds of wall time, on a machine loaded to 21 to 29 runnable processes on 8 cores
(``common`` 15 s, ``rxreq_excl`` 67 s, ``rxreq_reserve`` 84 s, ``rxreq_retry`` 151
s, ``rxreq_retry_fair`` 6 s, ``rxreq_retry_fair64`` 33 s, ``pocq_tracker`` 198 s,
``pocq_cover`` 83 s, ``pocq_pick_turn`` 33 s, ``pocq_pick_wait`` 19 s, ``sn_slots``
17 s, ``sn_report_bound`` 35 s, ``sn_resend`` 14 s, ``slc_port_wait`` 18 s,
``slc_port_cover`` 16 s, ``link_credits`` 4 s, ``sf_victim_wait`` 7 s,
``slc_evict_wait`` 14 s). ``slc_evict_store`` was then a bounded check of the earlier
eviction queue and failed, as below. On the present queue it closes by induction in
142 s, and ``slc_evict_wait`` passes again with the new helper ``h_masks``, both run
alone.

Before the SF victim buffer, eviction queue and resend jobs, all 15 jobs passed
together in ``make formal JOBS=2``, in 14 minutes 35 seconds of wall time and 14
minutes 8 seconds of processor time, on a machine loaded to 42 to 45 runnable
processes on 8 cores (``common`` 38 s, ``rxreq_excl`` 150 s, ``rxreq_reserve`` 198
s, ``rxreq_retry`` 355 s, ``rxreq_retry_fair`` 11 s, ``rxreq_retry_fair64`` 99 s,
``pocq_tracker`` 400 s, ``pocq_cover`` 158 s, ``pocq_pick_turn`` 93 s,
``pocq_pick_wait`` 40 s, ``sn_slots`` 32 s, ``sn_report_bound`` 75 s,
``slc_port_wait`` 40 s, ``slc_port_cover`` 39 s, ``link_credits`` 7 s). Run alone,
``slc_port_wait`` and ``slc_port_cover`` took 16 s of processor time each and
``link_credits`` 4 s. A run of the same jobs before ``slc_port_wait`` watched a
bank, at a load of 37 to 50, took 8 minutes 3 seconds, and an earlier run of 14 jobs
at a load of 46 to 89 took 17 minutes 8 seconds, with ``pocq_tracker`` at 540 s of
the 600 s limit.

Before that, the jobs were run in two groups, each with the six older jobs and
without the other group's new jobs. The SN group ran in ``make formal`` with
``JOBS=2`` and passed, in 10 minutes 8 seconds of wall time, on a machine shared
with other runs (``common`` 65 s, ``rxreq_excl`` 259 s, ``rxreq_retry`` 102 s,
``rxreq_retry_fair`` 9 s, ``rxreq_reserve`` 182 s, ``pocq_tracker`` 509 s,
``sn_slots`` 16 s, ``sn_report_bound`` 34 s). ``sn_slots`` took 29 to 48 s and
``sn_report_bound`` 43 s in single runs beside other jobs. The pick group passed in
``FORMAL_TIMEOUT=1500 make formal JOBS=3``, all ten of its jobs in 8 minutes 43
seconds of wall time and 9 minutes 36 seconds of processor time, on a machine loaded
to 43 to 55 runnable processes on 8 cores (``common`` 30 s, ``rxreq_excl`` 244 s,
``rxreq_reserve`` 212 s, ``rxreq_retry`` 206 s, ``rxreq_retry_fair`` 9 s,
``rxreq_retry_fair64`` 58 s, ``pocq_tracker`` 430 s, ``pocq_cover`` 185 s,
``pocq_pick_turn`` 71 s, ``pocq_pick_wait`` 43 s). In an earlier run at a load of 55
to 72, ``pocq_tracker`` and ``pocq_cover`` (then still writing VCD traces) reached
the default limit of 600 s. At a load of 12 to 20 the six older jobs took 8 s to 122
s each (``pocq_tracker`` 122 s). With one job per core the wall time is that of the
longest job. The limit of a job is now 1,200 s (``FORMAL_TIMEOUT``), about twice the
longest job seen on a loaded machine, so that load alone does not fail a proof.

PDR on an early form of ``sn_slots``, before the fault below was fixed, had proved
16 of its assertions after 14 minutes and was stopped, so the SN jobs run by
induction as well.

PDR on ``pocq_tracker`` ran 10 minutes without closing, and the retry and
reservation jobs did not close by PDR in 7 to 15 minutes either. The induction
jobs replaced them.

``reserve_kept`` in ``jun_rxreq`` counts grants where they are made and credit uses
where the unit decides them, as the harness does, and both read the loaded
reservation. The harness also counts the RN's own credits, from the PCrdGrants it
receives, only to keep its requests legal.

The tracker, retry and reservation jobs were each run against a copy of the unit
with one fault put in by hand, and the job failed. ``rxreq_reserve`` failed when a
release gave back a reserved entry before a pool entry, and the same fault gave a
counterexample within 18 cycles in a bounded run. ``rxreq_retry`` failed when a
grant and a credit use in one cycle added a credit, and a bounded run of it gave a
counterexample at cycle 4. In the unit test, ``reserve_kept`` fired when the clamp
left out the fields above a class.
``pocq_tracker`` failed when an entry became ready with its line predecessor still
live, and a bounded run gave a counterexample to the same-line serialization at
cycle 12. Earlier, its bounded form failed ``a_alloc_fresh`` when the lowest free
entry was computed with a wrong carry. ``sn_slots`` failed on three copies of
``jun_sn``: with a slot choice that took the highest free slot (``a_open_lowest``, a
counterexample at step 2), with a direct read freed at its owner's release without
its generation moving on (``h_slots``, at step 7 of a bounded run of depth 14), and
with a response match that ignored the generation (``a_rsp_live``, at step 5 of a
bounded run). With the first fault the simulator failed ``flow_writes`` on
``a_open_lowest``. A bounded run with the report bound lowered to one cycle found a
wait of two cycles at step 14. With the bound lowered to two cycles the induction
failed but the base case of 8 steps passed, so whether a wait of three cycles can
be reached with two slots is not shown. The faults are not kept.

``slc_port_wait`` was run in bounded mode against two copies of ``jun_wflow_down``.
With every bank pointer moved on every new grant, whatever its bank, the other
requester entered the watched one's bank twice at step 3 (``a_enter_once``, with the
helper invariants left out). With the held grant no longer bypassing the arbiters,
``a_request_held`` failed at step 2. With the bank round robin's pointer held still,
a fixed priority, ``a_bank_turn`` failed at step 5, and with its bound cut to two
passes it failed at step 4 on the unchanged unit. A bounded run in which the other
requester may never enter the bank during the wait failed at step 2, and
``slc_port_cover`` shows the rest of the reach. In the simulator
``a_slc_enter_once`` held in ``slc_bank_wait`` on seeds 1 and 2, and in ``random``,
``random_set_pressure`` and the three reset tests on seed 1.

``link_credits`` was run in bounded mode against three copies of the link units. A
``jun_link_tx`` that dropped a returned credit when a flit was offered without one
failed ``a_tx_credits_kept`` at step 2, and one that sent without a credit failed
``a_tx_flit_credit`` at step 2. A ``jun_link_rx`` that did not count a place freed
while disabled failed ``a_rx_credits_kept`` at step 5. A ``jun_link_tx`` that sends
on a credit returned in the same cycle passed, which is right, because the
partner counts that credit as given before the flit reaches it. In the link unit
test ``credits_counted`` fired on a copy that expected one credit more than it was
given.

``sf_victim_wait`` and ``slc_evict_wait`` were run in bounded mode, with the helper
invariants left out, against copies of their units. With the round robin of
``jun_buffer_offer`` held still (a fixed priority), lower entries that were pushed
again took the snoop offer ahead of the watched entry, and ``a_victim_leaves``
failed at step 25. With a replay that set its eviction wait without masking an
eviction entry freed in the same cycle, the watched entry waited for a free that had
already passed, and ``a_victim_leaves`` failed at step 16. With the bound one cycle
lower, the unchanged ``jun_sf_victim`` failed at step 24 (a life of 19 cycles, with
TAKE 2 and the other bounds 1) and, for a life with a replay, at step 26, so the
bound is reached. A ``jun_slc_tag_evict`` that sent a failed write again whatever
its reissue bit failed ``a_evict_answered`` at step 31, and one that kept a failed
write waiting for an answer without sending it again failed at step 31 of a run of
depth 40. With the bound one cycle lower, a run of 40 steps found no counterexample
for a first write on the unchanged queue, so the eviction bound is not shown to be
reached. It counts 7 entries ahead of the watched one at each offer, and the passes
stop pushing at one free entry.

``sn_resend`` was run in bounded mode, with its own helper invariants left out. With
new requests taken ahead of an owed write (``jun_sn_issue`` gating the resend by a
new request instead of the reverse), ``a_resend_sent`` failed at step 12, and with
the bound one cycle lower the unchanged unit failed at step 14, where with CREDIT 2
the lower slot's write failed while the higher one waited and took the next credit.

In the simulator ``jun_tb_victim_wait`` and ``jun_tb_evict_wait`` are bound into
``jun_sf_victim`` and ``jun_slc_tag_evict`` in every top-level test. They measure
the neighbour waits of the two bounds at the unit's ports, in each entry's own life,
and check the entry's life, or its reads and writes, against the bound with those
waits. ``victim_waits_for_eviction``, ``back_invalidation_evict_queue``,
``victim_write_fail``, ``sf_victim_slc_meet``, ``recovery_sf_pressure``,
``back_invalidation_rn_timeout``, ``dirty_victim_parked``, ``random_sf_pressure``,
``random_set_pressure``, ``put_back_queue_full``, ``random``,
``victim_write_after_drain`` and ``sf_victim_accepted_write`` ran on seed 1 and
passed. The longest victim buffer life was 1,514 cycles against a bound of 1,520, in
``back_invalidation_rn_timeout``, whose RN answers late, and the longest eviction
read and writes took 429 cycles against 442, in ``victim_waits_for_eviction``. In
Verilator, ``back_invalidation_evict_queue`` and ``sf_victim_slc_meet`` passed on
seed 1 with both checkers. With the offer terms cut to one offer, both checkers
fired in ``random_sf_pressure`` and ``sf_victim_slc_meet``.

``slc_evict_store``, first written as a bounded check at depth 26, found a fault.
The put-back cache write of a line could wait longer than two rounds of the read
offer, and the traffic that held it could go on, so the wait had no bound. Such a
write was offered only in a cycle with no eviction read waiting to be offered,
because the way it writes may be one whose dirty line was just pushed. In the
counterexample the pick grants a parked line's put-back pass at step 3, the pass
writes its way at step 4, and the entry waits for its cache write from step 5. Dirty
victims are pushed at step 1 and then in every second cycle from step 4 to step 20,
and each is offered and taken at once (READ_TAKE 1), so a read waits in every cycle
from step 5 to step 22. At step 23 the watched entry has waited 18 cycles. The same
pattern of pushes can repeat for as long as the SN answers fast enough to keep two
entries free, and the line's requests wait all that time. The queue now keeps, for
each entry, the eviction reads still to be requested when its put-back pass wrote
the way, its own victim's among them (``reads_ahead_q``), and the cache write waits
for those alone. Later victims are of other ways, because the way stays held until
the write is done. The flows now state the rule and its bound of 2 x 8 x *L* + 2
cycles, which the job proves by induction. On the earlier queue the job's bounded
run fails at step 23.

The first induction of ``sn_slots`` failed on the write data sequencer, in a state
where beats of an aborted write still waited on SN TXDAT when the slot's generation
had come round to theirs. The unit test ``sn`` then showed it to be a real fault
(``stale_write_data``): the next write of that TxnID took the old last beat for its
own and sent its Comp event a cycle before its own last beat left, which with the
data buffer busy lets the owner release the buffer line before it is read.
``jun_sn`` now starts a slot's write data only when no beat of an earlier write of
the slot is on its way, and counts a last beat only for a write whose data has
started (microarchitecture, section on the SN and flow sequencer ports). The unit
test fails without the change.

The pick jobs found a fault. Before the turn was kept, a requester that started to
want a pass earlier in the round took the turn from a held one, which could then be
picked as the lowest eligible without the turn moving. On that design a bounded run
of the ``pocq_pick_turn`` harness fails ``a_turn_kept`` at step 8, and a bounded run
of the pick-wait property with the harness at 8 entries (depth 62) gave a wait past
48 cycles at *G* = 1, failing at step 55, with entries 6 down to 0 taking the turn
from one another while the watched entry 7 waited. The six-cycle turn is not shown
tight: with the turn held to five cycles, a bounded run of 20 steps found no
counterexample. A sixth cycle needs passes on three sets of the holder's bank, and
the harness has two sets per bank. A bounded run of the pick harness with the wait
held to 16 cycles fails at step 23, at 8 entries and at the default requesters, so
long waits are reached. The fairness jobs were not run against a unit fault. Their
bound was shown tight instead: with one grant fewer allowed, a bounded run at a
queue of 4 fails at step 8. In the unit test of ``jun_rxreq``,
``grant_within_queue_depth`` fired when its bound was cut to 2 grants.

``jun_dbuf`` has no line allocator. Each buffer line belongs to a fixed owner (tracker
entry *e* is line *e*, then the SF victim buffer entries and the eviction queue
entries), so a line is lost or shared only if its owner is, and the tracker job
shows that no entry is given out twice. ``jun_sn`` holds lines only by the owner
number of a slot, and the SN jobs show that a slot keeps its owner, reads its write
data from and writes its read data to that line only, and offers a parked line for
put-back once, with its owner and line.

Not proved: the SN report bound beyond two slots (``jun_tb_sn_slots`` checks it at
32 slots in every top-level test), the end of a write that an SN slot sends again,
which waits on the SN's answers (``sn_resend`` proves that it is sent again and
``slc_evict_wait`` proves the eviction queue's own reissue), the progress of a
parked line beyond its put-back cache write (``slc_evict_store`` bounds that write),
the SF victim buffer and eviction queue waits with neighbour waits over 8 cycles or
without the neighbour bounds the jobs assume, the wake of a tracker entry that waits
for such an entry to leave (the tracker job keeps both buffers idle), the SN's Comp
events to the flow sequencer, its WriteDataCancel messages and error records, and
the fields of the requests and data it sends, the pick-wait bound with the default
set and bank counts (the harness has 4 sets in 2 banks, where as in the default
build two passes on one set always share a bank), the per-pair grant order at the
shipped queue of 64 (``rxreq_retry_fair64`` follows the RetryAck's own entry and
relies on the queue keeping push order, which ``entries_in_order`` of
``jun_fifo_head`` checks in simulation, while the count of the pair's retries ahead
closed at 8 but not within 25 minutes at 64), the retry bound while retries wait in
the overflow (the specification states none), the held-way records, and monitor
replacement when full. The SLC port bounds are proved in grants, not cycles.

Not yet covered
===============

* ``IRQ_STATUS`` and ``irq_err`` are not checked against the injected faults.
* The recovery run ties a fault on snoop data or a victim write to the requests open
  on its line. A fault that meets no open request on its line (a back-invalidation
  or victim write with nothing waiting behind it) is checked for its record only.
* The RN model sends no TagOp Match writes or ordered reads outside the directed
  tests. It accepts ReadReceipt and CompData in either order.
* ``flow_writes`` with ``+backpressure`` is in no Makefile list.
* Saturation of the corrected-error counters at 0xFFFF is not run, because it takes
  65,535 faults of one class.
* The reference model names allocation as the Home choice of a pass only for reads
  and Immediate writes, so the ``cg_pass`` bins of allocation on CopyBack and
  Write Zero passes stay unhit although ``ALLOC`` allows both.
* Two RNs that both return dirty data for one snoop are not directed, because the
  specification does not say which data Home keeps.
