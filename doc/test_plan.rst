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
``TOP_KNOWN_FAIL`` run on seed 1 and are reported without deciding it. The reference
model passes its own self-test (``tb_ref_model``, run as the unit test
``ref_model``) on sequences worked out by hand from the specification.

Environment
===========

* The mesh model gives credits on the three Home TX channels, withholding them at
  random with ``+backpressure``, and sends on the RX channels only against credits
  that Home returned. It carries the direct RN and SN messages (DWT data, the SN's
  DBIDResp, Persist, TagMatch and DMT CompData) with a delay of up to 16 cycles.
* Each RN model keeps its lines in I, SC, UC, UCE, UD or UDP, answers snoops from
  the state it holds when the snoop arrives, and picks among the legal responses at
  random. It sends exclusive loads and stores with an LPID when a test asks for them. It chooses WriteDataCancel, CAH, separate or combined CompAck, ExpCompAck
  and the QoS class per request, and re-sends a retried request after its PCrdGrant,
  oldest first for each class.
* The RN model sends traffic outside the protocol only in one mode, which
  ``snoop_data_extra`` sets for the next snoop of a line (``tb_bad_snoop``). The RN
  then answers with clean data although RetToSrc is clear, claims dirty data from an
  SC copy, sends the two beats of its data message apart so other messages come
  between them, or sends its data message a second time with other bytes.
* The SN model holds memory, a poison bit per word and a point of persistence. It
  answers within 4 to 40 cycles (fixed 40 cycles for the bandwidth run), chooses
  separate or combined responses, sends SnNotice with every direct message, checks
  parity on direct data and sets ``data_fault``, and injects NDERR, DERR and silence
  (all or nothing) by percentage.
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
  it gets DBIDResp then Comp under ``rsp_combined``.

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
     - scoreboard, ``check_persisted`` for Persist and CompPersist and for the Comp
       of CleanSharedPersist (the SN's persisted copy must equal the model's memory
       image), ``check_cmo_persisted`` for CompCMO (SN memory), and model event order
   * - Every standalone CMO and every write or CopyBack with a CMO sent
     - ``random``, ``check_cmo_mix`` over the requests seen on RXREQ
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
exhausted, a DWT request, a WriteDataCancel sent downstream and the interrupt
(``c_retry``, ``c_grant``, ``c_back_invalidation``, ``c_tx_stall``, ``c_dwt``,
``c_cancel_down``, ``c_irq``).

The covergroup ``jun_coverage::cg_pass`` is sampled at the end of every pass. Its
coverpoints are the flow, the SF class, the SLC state as the pass found it (with a
bin for a clean copy that may have been dropped) and the Home choice (plain,
combined responses, DWT, allocation, write-through, CMO at Home, CMO to memory, Comp
alone). It crosses flow with each of the others, and flow and choice with the SF
class and with the SLC state. Two smaller covergroups go with it. ``cg_exclusive``
crosses the opcode of an exclusive access with its outcome (load, passing store,
failing store), and ``cg_snoop`` crosses each snoop type with the data its answer
carried and with its Resp. The crosses are plain, and the bins that no flow can
reach (a read with DWT, for example) are taken out by the exclusions below.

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
bin once a test reaches it. The bins excluded today are the flow and Home choice
pairs that no legal flow reaches: combined responses outside the Immediate and
Write Zero flows, DWT outside the Immediate flow, write-through outside the Immediate
and Write Zero flows, a CMO choice on a read or a Write Zero, and Comp alone outside
CopyBack. They take 216 of the 559 bins of ``cg_pass``. In ``cg_exclusive`` a load
never passes or fails and a store is never a load (13 of 35 bins excluded), and in
``cg_snoop`` the responses that the snoop response table of the flows specification
does not accept are excluded (17 of 89).

Some logic is in no figure, because Verilator gives it no point:

* A continuous assignment has no line point. Only a ``?:`` inside it gives branch
  points.
* The functions of ``jun_pkg`` carry no points.

Coverage run
------------

We built ``tb_jun_hn`` and the unit tests ``rxreq``, ``pocq``, ``ram``, ``sn`` and
``slc_scrub`` with ``COVERAGE=1`` through the Makefile's rules, ran every test of
``TOP_PASSING`` once on seed 1, and counted the passing runs with
``dv/coverage/summary.py``. A ``make coverage`` run on the same builds then gave the
same figures. The ``dbuf`` unit test failed in the coverage build (a poisoned word
read back without poison, README, known issues), so it is out of the list and the
figures. ``bandwidth`` and ``mode_sweep`` were stopped after more than two minutes
each, so ``COVERAGE_TOP_TESTS`` leaves them out. ``dbuf_bit_flip`` and
``direct_data_faults`` fail in Verilator only (README, known issues) and are out of
the figures. The other 72 top-level runs and the five unit runs passed:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - common
     - 121 of 123 (98.4%)
     - 64 of 65 (98.5%)
   * - dbuf
     - 334 of 337 (99.1%)
     - 95 of 100 (95%)
   * - jun_hn
     - 178 of 181 (98.3%)
     - 71 of 76 (93.4%)
   * - pass
     - 362 of 371 (97.6%)
     - 192 of 208 (92.3%)
   * - pocq
     - 318 of 318 (100%)
     - 123 of 123 (100%)
   * - ras
     - 169 of 172 (98.3%)
     - 50 of 58 (86.2%)
   * - regs
     - 100 of 108 (92.6%)
     - 48 of 57 (84.2%)
   * - rxreq
     - 307 of 307 (100%)
     - 124 of 124 (100%)
   * - sf
     - 140 of 141 (99.3%)
     - 49 of 51 (96.1%)
   * - sf/slc_tag
     - 34 of 34 (100%)
     - 14 of 14 (100%)
   * - slc_data
     - 236 of 236 (100%)
     - 124 of 127 (97.6%)
   * - slc_tag
     - 208 of 211 (98.6%)
     - 97 of 99 (98%)
   * - sn
     - 439 of 445 (98.7%)
     - 122 of 125 (97.6%)
   * - snp
     - 248 of 257 (96.5%)
     - 93 of 99 (93.9%)
   * - tx
     - 96 of 96 (100%)
     - 24 of 24 (100%)
   * - wflow
     - 667 of 693 (96.2%)
     - 263 of 280 (93.9%)
   * - All RTL
     - 3,957 of 4,030 (98.2%)
     - 1,553 of 1,630 (95.3%)

Branches of jun_ras and jun_regs are under the 90% target, so ``make coverage``
fails today. Their holes are register accesses no test makes (IRQ_ENABLE, VERSION,
CONFIG0, CONFIG1, the CE counters and a record beyond the last), a RESPERR_MAP field
set to the EXOKAY encoding, a watchdog tick or limit of zero, CE counter saturation,
and watchdog reports that must wait for the record path. The cover properties were
all hit. Of the bins that no exclusion names, ``cg_exclusive`` hit 22 of 22,
``cg_snoop`` 71 of 72 (SnpCleanInvalid answered with clean data is missing) and
``cg_pass`` 212 of 343. The ``cg_pass`` bins missed are three-way crosses that
still need a test or a reason to exclude them.

The random and reset tests, ``own_write_fail``, ``rn_timeout``, ``ram_flip_sweep``
and the ``slc_scrub`` unit test failed in Verilator in an earlier run and pass now. ``rn_timeout`` and ``ram_flip_sweep`` met a testbench race. A thread
of the test that started an APB access in the time step in which another thread had
set the bus idle drove ``psel`` and ``penable`` through the clocking block in the
same step, and Verilator applied the two threads' drives out of order, which left
``penable`` without ``psel``. A thread now takes the bus a clock after another
thread set it idle. The others pass without a change of ours. The ``dbuf`` unit
test passes in the build without coverage on seeds 1 to 5 but not in the coverage
build.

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
       CAH and CleanSharedPersistSep, and a rotating set of three writes with CMO,
       two CopyBacks with CMO and two dataless CMOs
     - the choice of each mode field
     - Mode and allocation (I)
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
       them with slow CompAcks and snoop answers
     - dirty SF victims meet SLC fills and victims, no data lost
     - Snoop filter, System level cache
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
   * - ``victim_write_fail``
     - Dirty SLC victims that fail downstream twice (S4, R1)
     - reissue, line parked poisoned, POISON RespErr on reads until a full write,
       one record per failure with the reissue bits
     - Failed downstream writes, Poisoned SLC lines (I)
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
     - 2,000 random requests on 64 lines with faults on about 1% of write data,
       snoop data and SN requests, and SRAM flips in every array. A background
       poller reads and frees the records.
     - every fault recorded, every request it hits ends within 4,096 cycles of the
       later of its issue and the fault, no PROTOCOL or RN_TIMEOUT record
     - Recovery bound (I), Error records (I)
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
     - P
   * - ``random_set_pressure``
     - As ``random``, with its 64 lines kept in four SLC sets, so that every set
       evicts and back-invalidates
     - all flows
     - KF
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
     - Eight RNs alternate MakeUnique and WriteBackFull on 32 lines each held in the
       SLC, up to four requests in flight per RN (``+outstanding=N``), SN at 40
       cycles. Prints the RXDAT beats in the 20,000 cycles from the first RXREQ
       flit (target 18,000), the port counts, the answer time, the event counters
       and the resource they point to. The figure does not decide the result.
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
     - P. The bandwidth figure does not decide the result.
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
       ``dirty_victim_parked``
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
     - none
   * - ``rn16_t8_sf64``
     - 16
     - 8
     - 64
     - ``reset_first_cycle``, ``random_carried``
   * - ``rn2_t64_sf4096``
     - 2
     - 64
     - 4,096
     - none

Each configuration runs ``write_unique_full_miss``, ``flow_reads``, ``flow_writes``,
``retry_storm``, ``random_carried`` and ``reset_first_cycle`` (``TOP_CONFIG_TESTS``)
on seeds 1 to 3. The pairs of ``TOP_CONFIG_KNOWN_FAIL`` also run on every seed,
because they fail on some seeds only, and do not decide the result.

``make top-verilator`` builds the top-level testbench in Verilator and runs every
test of ``TOP_PASSING`` on seed 1, with every register started from a random value
(``+verilator+rand+reset+2``). The tests of ``TOP_VERILATOR_KNOWN_FAIL`` fail in
Verilator alone. They run too and are reported, but do not decide the target.

In its last run, with the list as it then stood, 72 tests passed. ``dbuf_bit_flip``
and ``direct_data_faults`` failed as listed, ``bandwidth`` ran past the 600 s limit
and ``victim_write_fail`` failed, and these two have joined the list since. Every
other test of ``TOP_PASSING`` passes in both simulators on seed 1.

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
       with backdoor single and double flips (S5).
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
       and after completion, and a flood of cancels.

Formal
======

``make formal`` runs every SymbiYosys job of ``dv/formal`` (one ``.sby`` file each,
with its harness beside it) and prints one line per job with its mode, engine and
depth. A job passes only when its proof closes, its bounded check finds nothing or
every cover is reached. A counterexample, an undecided proof, a timeout or a run
that cannot start fails the target.

Each harness drives the unit's inputs with free values, made legal by the rules of
the neighbouring units, and keeps a shadow model written from the specification.
Yosys takes only immediate assertions, so the properties are written that way in
the harness. The same property is written again as concurrent SVA at the end of
the unit, where the unit and top-level tests run it in the simulator.

The tracker jobs build a copy of ``jun_pkg`` with ``TRACKER_MAX`` 8 and ``ENTRY_W``
3, so the tracker has eight slots in all. At 64 slots the model is too large for a
bounded check of useful depth. The SF victim buffer and the eviction queue are
idle in these jobs, and the pass outcome comes back in P3 with a free replay bit.
wflow releases only passed entries and asks for at most one second pass between
a pass and the release.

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
   * - ``pocq_tracker``
     - ``jun_pocq`` with 8 entries, 4 SF and SLC sets in 2 banks, 8 lines
     - An allocation gets the lowest free entry and never a live one. Entries
       leave only by release. A first pass is taken only by a waiting entry and
       carries its line. Two live entries on one line are never both past the
       hazard check, and the one past it is the older.
     - bounded, depth 20
     - ``a_entry_by_alloc``, ``a_entry_by_release``, ``a_line_serial``
   * - ``pocq_order``
     - as ``pocq_tracker``
     - A write of an ordered stream (Order 0b10 or 0b11 from one source) starts
       its first pass only after the passes of all older writes of the stream
       succeeded. Fails today, see below.
     - bounded, depth 20
     - ``a_stream_order``
   * - ``pocq_order_request``
     - as ``pocq_tracker``, no Order 0b11
     - The same property for request-ordered streams alone.
     - bounded, depth 20
     - ``a_stream_order``
   * - ``pocq_progress``
     - as ``pocq_tracker``
     - An entry that waits with no older live entry on its line and no unpassed
       older write in its stream shows in P0 within 14 cycles.
     - bounded, depth 28
     - none
   * - ``pocq_cover``
     - as ``pocq_tracker``
     - Reached: allocation, a chain on one line behind a passed entry, a stream
       member in its pass behind a passed one, a replay, the release of an
       ordered write and a second pass.
     - cover, depth 20
     - none

The tracker checks are bounded. The init sweep takes the first 9 cycles, so
``pocq_tracker`` and the order jobs cover the first 11 cycles of traffic and
``pocq_progress`` the first 19. A wait of 13 cycles is already reached by cycle
25, almost the whole time since the first allocation, so the progress job shows
no bound that holds for runs of any length, and a ready entry starved by other
entries' replays is not ruled out. The concurrent twin of the stream order reads the
tracker's own stream links, so it does not see a write the tracker left out of
its stream.

``pocq_order`` fails. A write with Order 0b11 is not made a member of its
source's stream (``alloc_ordered`` tests for 0b10 only), so it can pass before an
older request-ordered write of the same source, while the interface
specification handles 0b11 as 0b10.

Not proved: the SF victim buffer and eviction-queue waits of the tracker, the
held-way records, the retry credits of ``jun_rxreq``, monitor replacement when
full, and the link credit units.

Not yet covered
===============

* ``IRQ_STATUS`` and ``irq_err`` are not checked against the injected faults.
* The recovery run does not time requests hit by faulty snoop data, because the
  snooped RN does not know the request that caused the snoop.
* The RN model sends no TagOp Match writes or ordered reads outside the directed
  tests. It accepts ReadReceipt and CompData in either order.
* Clean CopyBack data allocated under ``copy_back`` and later evicted is not directed.
* ``flow_writes`` with ``+backpressure`` is in no Makefile list.
* The SN model answers WriteNoSnpZero with Comp only, never with CompDBIDResp.
* Two RNs that both return dirty data for one snoop are not directed, because the
  specification does not say which data Home keeps.
