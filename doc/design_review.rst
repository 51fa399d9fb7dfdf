#############
Design review
#############

The plan was reviewed twice before unit design, each time by readers who had only the
requirements and the plan and who worked concrete cases through it. The table keeps
every fault they could show, with the fix now in the specification and the tests
that cover it. A top-level test is named passing when it is in ``TOP_PASSING`` of
the Makefile and known failing when it is in ``TOP_KNOWN_FAIL``. Where no test
covers a case, the column says so, and the case is listed in the test plan.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A pass on another line of the same SF set evicts a line whose ReadUnique is
       allocated but has not passed, or an SLC victim is chosen under a WriteBackFull
       whose data is still coming, so stale data is read or a line ends untracked.
     - high
     - Live entries keep the SF and SLC set and way they hold, and victim choice masks
       them (the pass replays when every way is held). P2 compares each pass against
       the victim buffer and the eviction queue and blocks on a match. A victim-buffer
       write-back waits for an eviction-queue entry on the same line.
     - pocq unit test (held masks, blocking on buffer entries); top-level
       ``sf_victim_slc_meet``, ``random_small`` and ``victim_write_fail`` (passing)
   * - R2
     - With DWT a late SN answers after the watchdog completed the requester, and its
       DBIDResp later lets old data overwrite a newer write. A silent SN leaves the
       requester waiting for a DBIDResp, and bad parity on direct data is never logged.
     - high
     - Subordinate contract: answer within a bound below the watchdog limit or send
       nothing more, check parity on direct data and flag it in Comp. On an abort Home
       sends the owed messages. A late DBIDResp on a dead slot gets WriteDataCancel.
     - top-level ``silent_sn_after_dbid``, ``silent_sn_dwt``, ``silent_sn_dmt``,
       ``dwt_persist_poison``, ``late_dbid_dead_slot``, ``late_dbid_newer_write``,
       ``direct_data_faults`` and ``recovery`` (passing)
   * - R3
     - An ordered write gets DBIDRespOrd at allocation, then takes DWT, and the SN
       sends a second DBID response.
     - high
     - A write whose DBID response Home already sent always takes the no-DWT path.
     - top-level ``ordered_stream_set_fill`` and ``mode_sweep`` (passing)
   * - R4
     - CopyBack data kept or dropped by SF presence: Resp I data written after a crossing
       snoop, or valid UD data dropped after an SF double-bit error lost the owner way.
     - high
     - Keep or drop by the Resp state in the data. Allocate only for the named owner,
       undo an allocation whose data came as I, and place unplanned valid data.
     - top-level ``write_back_race`` and ``copy_back_snoop_race`` (passing); the
       CopyBack after an SF double-bit error has no directed test
   * - R5
     - After WriteDataCancel on a persist write with a dirty owner, CompPersist goes out
       before the owner's dirty data reaches the point of persistence.
     - medium
     - At cancel only Comp and an unobserved non-persist CompCMO go at once. Dirty
       copies are written downstream and persisted before Persist, CompPersist or an
       observed CompCMO.
     - top-level ``persist_cancel_dirty_owner``, ``persist_cancel_dirty_slc`` and
       ``persist_copy_back_lost_line`` (passing)
   * - R6
     - An entry is released while its SLC write still waits for the bank, so a
       following read hits old data, or the reused dbuf line is overwritten.
     - high
     - Release waits until every move that reads the line has read it. SLC banks serve
       accesses in request order.
     - no directed test; the release rule is exercised by every passing top-level
       test, and ``flow_writes`` with ``+backpressure`` is in no Makefile list
   * - R7
     - A WriteUniqueFull miss allocates a way valid-dirty, the RN cancels, and a later
       read returns the victim's bytes.
     - high
     - A way is never left valid without its whole line. An undo pass invalidates an
       allocation whose data was cancelled or came as I. Partial-write misses do not
       allocate.
     - top-level ``cancel_allocating_miss`` and ``copy_back_resp_i_miss`` (passing)
   * - R8
     - An exclusive store always fails because the requester's load hit locally and
       never set the monitor.
     - medium
     - A failing exclusive store sets its own monitor.
     - top-level ``excl_local_load_store`` and ``excl_clean_unique`` (passing); rxreq
       unit test (monitor model)
   * - R9
     - One cycle for an 81-way pick, the hazard filter, the set mux and the drive to
       the macros misses 2.5 ns.
     - high
     - A pick stage (PK) arbitrates on a registered ready vector and registers the
       winner. A new entry with no hazard loads the pick register directly.
     - pocq unit test (direct load), top-level ``latency`` (passing) and
       ``make synth TOP=jun_hn``
   * - R10
     - The bandwidth budget counted only half of the re-acquire and write-back loop.
     - high
     - The budget counts 0.9 passes a cycle. dbuf has four 1R1W banks, the SF 16
       banks and each tag copy 8.
     - top-level ``bandwidth`` (passing, 0.979 beats a cycle on seed 1)
   * - R11
     - Round-robin that skips a class whose entries are held passes 64 grants before a
       retried request of that class gets a credit.
     - medium
     - Grants go strictly in order, and nothing is granted ahead of the head. A class
       with pending retries retries new requests too.
     - rxreq unit test (retry storm with the tracker full); top-level ``retry_storm``
       (passing)
   * - R12
     - A watchdog on entry age aborts healthy requests that waited behind an aborted one
       on the same line.
     - high
     - The watchdog times each wait on the SN from the cycle the wait began.
     - top-level ``silent_sn_dwt`` (passing), in which a write and a read of the line
       follow the abort; ``rn_timeout`` (passing) for waits on RNs

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - After an SF double-bit error loses an owner way, the owner's WriteBackFull data
       goes downstream while the SLC keeps an older valid copy, and a later read hits
       the stale copy with no error.
     - high
     - Unplanned valid CopyBack data overwrites the SLC way when the line hits there
       and goes downstream only on an SLC miss.
     - top-level ``sf_double_bit`` (passing) loses the way of two sharers, and
       ``sf_lost_owner_copy_back`` (passing) the owner's way, with and without an
       SLC copy
   * - S2
     - Later writes of an ordered stream take every way of a set that their own stream
       predecessor needs, and wait for its completion, so nothing moves.
     - high
     - An ordered write becomes ready for its pass only after its stream predecessor's
       pass succeeded without replay.
     - pocq unit test (stream readiness); top-level ``ordered_stream_set_fill``
       (passing)
   * - S3
     - A silent SN after a direct DBIDResp makes Home send a second DBIDResp on abort
       and then wait for data that never comes.
     - high
     - The SN sends Home an SN_NOTICE with each direct DBIDResp, CompData and Persist
       (both or neither). On an abort Home sends only the messages still owed.
     - top-level ``silent_sn_after_dbid`` and ``silent_sn_after_dbid_messages``
       (passing)
   * - S4
     - A dirty victim's downstream write fails, the line is dropped, and later reads
       return old memory data as good. The same happens to a write already answered
       with CompDBIDResp.
     - high
     - The buffered line is kept and the write reissued once. If it fails again the
       line stays in the SLC as poisoned and barred from eviction, and reads return
       DERR with poison until a full-line write replaces it.
     - sn unit test (writes and eviction writes that fail once or twice); top-level
       ``own_write_fail``, ``lost_write_after_comp``, ``dirty_victim_parked``,
       ``victim_write_fail``, ``sf_victim_reissue_fail`` and ``eviction_reissue_fail``
       (passing)
   * - S5
     - A bit flip in the write buffer RAM is sealed into the SLC under fresh SECDED
       and later read as good data.
     - high
     - Every dbuf word is stored under SECDED with its poison bit and checked on every
       read and merge. Single errors are corrected, double errors poison the word, and
       both are logged.
     - dbuf unit test (backdoor single and double flips); top-level ``dbuf_bit_flip``
       (passing)
   * - S6
     - Round-robin over (RN, class) pairs gives an RN with many retried requests one
       credit every 16 grants, so its eighth request waits 128 grants.
     - medium
     - The (RN, class) of every RetryAck is queued and credits are granted in that
       order, which meets the bound while no more than 64 retries are pending.
     - rxreq unit test (grant distance); top-level ``retry_storm`` (passing)

Data path review
================

The change to the write data path (the SLC fetch of whole lines, overlapped
across data banks, and dbuf writes that keep no byte storing without a read) was
reviewed from the specification and the microarchitecture alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The fetch of a line is offered while the write of its beat 1 is still
       queued, so dbuf refuses it and the held pick costs a second cycle. At 0.45
       lines a cycle the fetcher runs at 0.9, not the 0.45 the budget gave.
     - medium
     - None in the RTL yet. The budget gives the fetcher 0.45 to 0.9 and names
       it as the resource closest to its limit.
     - top-level ``bandwidth`` (passing, 0.977 to 0.982 beats a cycle on seeds 1
       to 3, the fetch refused in 1,649 to 1,685 cycles)
   * - B2
     - An SLC data bank fetches its next line only after the head has left, so it
       writes one line every three to four cycles, not one every two.
     - low
     - The budget gives 0.25 a bank. No second line register is added, because
       the even load is under half of that.
     - top-level ``bandwidth`` (passing; a head write waits for its line in 30% of
       the bank cycles, see the bandwidth review, F8)
   * - B3
     - In the bandwidth run MakeUnique invalidates the SLC copy, so every
       WriteBackFull misses and allocates, and an allocation that evicts a dirty
       line costs reads and an SN write that the budget leaves out.
     - medium
     - The run takes lines back with ReadUnique, which hits the SLC and keeps its
       copy, and fails on any WriteBackFull that misses after the warm-up, counted
       on the pass result in the design.
     - top-level ``bandwidth`` (passing, every WriteBackFull a hit on seeds 1 to 3)
   * - B4
     - Two link writers filling one dbuf bank at full rate overflow its 8-entry
       queue when a beat is offered three cycles after its pop.
     - none
     - No fault as built. ``jun_hn`` offers a beat two cycles after its pop
       (``WRITER_LATENCY``), which leaves at most six beats uncounted by the
       ready, so a bank holds at most seven. The case assumes three cycles.
     - dbuf unit test (one-bank phases, with the queue overflow assertion);
       ``rxdat_after_ready`` and ``sn_rxdat_after_ready`` assertions at the top
   * - B5
     - The dbuf unit testbench builds the SLC reader for single beats, so the
       two-bank grant and the paired answer of the line reader are never run
       there.
     - low
     - None in this change. The line reader runs in every top-level test.
     - top-level ``bandwidth``, ``flow_writes``, ``random`` and ``random_small``
       (passing); no unit test

Bandwidth review
================

The write-back bandwidth budget and the four changes it proposed (the room flag at
the SLC request port, whole-line TXDAT reads, a second return register per SLC data
bank and a write-line prefetch) were reviewed from the specification and the
microarchitecture alone, with a cycle model of the SLC data path. We built the first
three. Figures are ``bandwidth`` beats a cycle on seed 1 unless given for seeds 1
to 3.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Whole-line TXDAT reads put a second line reader on the dbuf bank pairs. With
       a round robin per bank, each bank of a pair can grant a different line
       reader in every cycle, so neither is taken and the entries hang.
     - high
     - The two banks of a pair share one arbiter, which grants one reader both banks
       of its line, or the one bank of a beat read, or nothing. Assertions: one
       grant per pair, a line reader given both banks, no reader granted by both
       pairs.
     - top-level ``bandwidth`` on seeds 1 to 3 and the regression list below
       (passing). The dbuf unit tests run the pair arbiter with the SLC line reader
       only, so two line readers on one pair run only at the top level.
   * - F2
     - A room flag registered from the current count shows room for a bank with
       three of four entries in the cycle after it takes the fourth, so the bank is
       granted twice and the request is lost or holds the port again.
     - high
     - The flag is the bank queue's ready, its count register against the depth.
       That register already holds the previous cycle's push and pop. Assertion: a
       new grant names a bank with room.
     - top-level ``bandwidth`` (request port held 0 cycles on seeds 1 to 3), the
       assertion in every top-level run
   * - F3
     - The room flag, the second return register or the prefetch alone, or 16-entry
       bank queues alone, fall short of 0.9.
     - medium
     - Built whole-line TXDAT reads (0.728), then the second return register
       (0.851), then the room flag (0.979).
     - top-level ``bandwidth``, 0.979, 0.982 and 0.977 on seeds 1 to 3 (passing)
   * - F4
     - The prefetching fetcher holds a refused prefetch while another bank's head
       write waits unfetched.
     - low
     - None needed. The prefetch was not built, and the fetcher fetches head writes
       only.
     - not applicable
   * - F5
     - The budget text called every change of the RTL copies needed, put the TXDAT
       bound at little more than 0.85 and had the RNs keep 64 requests in flight
       against 8 RNs of 16 workers.
     - low
     - Corrected in the microarchitecture, Write-back bandwidth: 0.905 without the
       early read issue, a TXDAT bound of 0.875 to 0.89, and an RN limit of 8
       requests in flight.
     - not applicable (text)
   * - F6
     - The fill port is the one server still loaded to the target with little
       buffering, only the banks' return registers in front of it.
     - low
     - None. It carried 0.99 beats a cycle. A whole-line fill write is the next
       step if it limits.
     - top-level ``bandwidth``
   * - F7
     - The tracker budget of 71 cycles an entry depends on the RN turnaround, which
       the documents do not state.
     - low
     - None. As built the tracker held 59.6 entries on average and was never full.
     - top-level ``bandwidth``
   * - F8
     - The write-line prefetch was proposed for margin and is not built. A head
       write still waits for its fetch.
     - low
     - None. Heads waited for their line in 30% of the bank cycles, and the target
       is met.
     - top-level ``bandwidth``
   * - F9
     - The room flag drops a requester whose bank is full from the arbiter's
       request, so the round-robin pointer and its fairness assertion no longer
       bound its wait. ReadUnique data came up to 380 cycles after the request,
       against 145 with the whole-line reads alone.
     - low
     - Each SLC data bank keeps its own round-robin order, whose pointer moves only
       on grants into that bank, and a round robin over the banks with room picks
       one. While a requester waits, each other requester enters its bank at most
       once (microarchitecture, SLC data request port).
     - top-level ``slc_bank_wait`` (passing; failed on the earlier RTL), the
       wait checker in every top-level test, and the proof ``slc_port_wait``
   * - C1 to C4
     - A fill beat and a write fetch in one dbuf bank, a data bank read and write in
       one cycle, a WriteBackFull while its line's CompData drains, and a full queue
       behind the room flag.
     - none
     - No fault. Each was worked through cycle by cycle, and none needs the SLC
       request port to make progress.
     - top-level ``bandwidth``

Release 1.0
===========

Release 1.0 was cut once every failing run of the random regression had been traced
to its first wrong message. The faults below were not found by the reviews above but
by those runs and by reading the design around them. Each is fixed in the RTL and
the specification states the rule it broke.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A ReadOnce snoops the owner and leaves the SF row unwritten, so its pass
       records no held SF way. Another pass of the set takes the line as its SF
       victim, the back-invalidation takes the owner's dirty data, and the ReadOnce
       returns the SLC's stale copy.
     - data corruption
     - A request pass that hits the SF holds the hit way until its release. The
       assertion ``victim_not_held`` in jun_hn.
     - ``recovery_sf_pressure`` seed 1 (passing)
   * - R2
     - A read that hits the SLC and snoops reads its SLC way only after the snoop
       responses, and holds no way until then. An allocation in the same set can
       take that way first.
     - data corruption
     - A read whose source is the SLC holds the way from its pass. The assertion
       ``slc_read_way_kept`` in jun_hn.
     - ``slc_read_held`` (passing)
   * - R3
     - Eight twice-failed lines fill the eviction queue while they wait for their
       put-back passes, and each put-back must evict a dirty victim into the full
       queue, so none can pass.
     - hang
     - The queue keeps its last free entry for put-back victims, and a put-back
       frees its own entry once its line is stored (Poisoned SLC lines).
     - ``put_back_queue_full`` (passing)
   * - R4
     - A partial write that replaces all eight bytes of one word of a poisoned SLC
       line stores that word unpoisoned.
     - containment
     - A merge into a poisoned copy marks its buffer line to read as poisoned in
       every word.
     - ``poisoned_line_flows`` (passing)

The release rests on ``.ci/run`` passing on the release commit and on ``make pnr``
and ``make equiv`` for every unit, as the README's Release section lists. The
known issues that remain are in the README.
