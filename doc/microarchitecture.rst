###############################
Juniata-HN microarchitecture
###############################

The slice is built from the units below. Every unit runs on ``clk`` and the
synchronized reset from ``jun_reset_sync``, and the top ``jun_hn`` connects
them by name. Every type, including those that pass between the pass decision, the flow
sequencer and the subordinate requester, comes from ``jun_pkg``. The behaviour at the ports is given in the interface
specification, and this note only covers what passes between the units as they
are built.

Unit map
========

.. code-block:: text

    RXREQ --> jun_rxreq --alloc--> jun_pocq --PK--> P0..P3 -----> jun_pass --result--> jun_wflow
                 |                  ^   ^         jun_sf            |                   | |
                 |                  |   |         jun_slc_tag       |                   | |
                 |                  |   +------ pass outcome -------+                   | |
                 |                  +---------- release, second passes -----------------+ |
                 v                                                                        |
    TXRSP <-- jun_tx <--------------- responses, CompData requests -----------------------+
    TXDAT <--    ^                                                                        |
    TXSNP <--    +-- snoops -- jun_snp <-- back-invalidations -- jun_sf                   |
                                ^  |                                                      |
              RXRSP, RXDAT -----+  +-- CompAck, write data -------------------------> jun_wflow
                                                                                          |
    SN TXREQ, SN TXDAT <-- jun_sn <-- SN requests ----------------------------------------+
    SN RXRSP, SN RXDAT --> jun_sn --> SN events, slot completions ------------------> jun_wflow

    jun_snp (RXDAT port) ---------+                                +--> jun_tx (TXDAT)
    jun_sn (SN RXDAT port) -------+--> jun_dbuf, 80 lines, 4 banks +--> jun_sn (SN TXDAT)
    jun_slc_data (fill port) -----+                                +--> jun_slc_data (SLC writes)

    jun_wflow (SLC reads, writes), jun_slc_tag (eviction reads) --> jun_slc_data, 4 banks
    jun_slc_tag (eviction write-backs) --> jun_sn

    APB4 --> jun_regs <--> jun_ras <-- jun_hn_errors <-- error reports of every unit
                              ^
                              +--> SN wait start, stop and abort (jun_sn)

``jun_snp`` holds the RXRSP and RXDAT receivers. It routes CompAck and write
data to ``jun_wflow`` and writes snoop data into the buffer itself.
``jun_slc_tag`` holds the eviction queue and ``jun_sf`` the victim buffer.

Request pipeline
================

Each pass takes one cycle per stage, and the pick register holds the pass
during P0.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - PK
     - Round robin over the registered ready vector of tracker entries, second
       passes and victim-buffer passes, filtered by the hazard rule below. When
       no arbitrated candidate is eligible, a newly allocated entry with no
       address hazard loads the pick register directly. The winner is
       registered as a ``pass_req_t``.
   * - P0
     - The pick register drives the SF bank and both tag-copy bank addresses.
       The RAMs read at the clock edge that ends P0. Init passes read nothing.
   * - P1
     - The addressed rows are captured at the end of P1. ``jun_pocq_held``
       compares the pass's SF and SLC sets against the held-way records.
   * - P2
     - SECDED check and correction, tag compare, pLRU victim choice with the
       held-way masks, and the line compare against the victim buffer and the
       eviction queue. ``jun_pass`` reads the entry's ``req_info_t`` and the
       mode and allocation registers. Lookups are registered at the end of P2.
   * - P3
     - ``jun_pass`` decides. The SF row and both tag copies are written at the
       edge that ends P3, always as whole rows. The pass result goes to
       ``jun_wflow`` and the outcome (replay, block, held ways) to
       ``jun_pocq``.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 18 20 20

   * - Array
     - Banks
     - Bank
     - Row
     - Row width (bits)
     - Access
   * - SF
     - 16
     - ``set[3:0]``
     - ``set[11:4]``, 256 rows
     - 1,010 (16 ways of 62, 15 pLRU, 3 imprecise)
     - read end of P0, write end of P3
   * - SLC tags, two copies
     - 8 each
     - ``set[2:0]``
     - ``set[8:3]``, 64 rows
     - 751 (16 ways of 46, 15 pLRU)
     - read end of P0, write end of P3
   * - SLC data
     - 4
     - ``set[1:0]``
     - ``{set[8:2], way}``, 2,048 rows
     - 584 (8 words of 64 + 1 poison + 8 check)
     - two-cycle read, one access per two cycles
   * - dbuf
     - 4
     - ``{beat, line[0]}``
     - ``line[6:1]``, 40 rows
     - 292 (4 words of 64 + 1 poison + 8 check)
     - 1R1W, read data two cycles after the request

An SF way is valid exactly when a presence bit is set, so no valid bit is
stored. The tag pLRU tree carries no check bits and is read from the first
copy.

Hazard filter
-------------

A pass picked in cycle *t* reads its RAMs at the edge that ends *t* + 1 and
writes them at the edge that ends *t* + 4. A candidate (entry, second pass,
victim-buffer pass, direct load or init set) is therefore held in PK when:

* its SF set or SLC set equals that of the pass in P0 or in P1, or
* its SF bank (``set[3:0]``) or tag bank (``slc_set[2:0]``) equals that of the
  pass in P2, whose write meets its read.

The pass in P3 writes before the candidate reads and is not compared. The
round-robin turn stays with a held requester until it is picked, and the lowest
eligible requester takes the cycle meanwhile. The turn is kept in two levels,
over groups of eight and within the group.

While the init sweep runs it owns PK and picks one set a cycle, for the larger
of ``sf_sets`` and ``slc_sets``. ``jun_slc_data`` sweeps its own rows in
parallel, one per bank every other cycle. Link credits are given once both
sweeps have ended.

Unit interfaces
===============

Timing is the cycle in which a signal is valid, counted from the event named.
"Level" means the signal is held until its handshake or event.

jun_rxreq and jun_pocq
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``alloc_valid``, ``alloc_req``
     - rxreq to pocq
     - ``alloc_req_t``
     - The cycle after the RXREQ flit (link FIFO output). Never refused.
   * - ``alloc_entry``
     - pocq to rxreq
     - ``ENTRY_W``
     - Same cycle, lowest free entry. It is the DBID and the dbuf line.
   * - ``released_valid``, ``released_class`` (rxreq ``release_valid``,
       ``release_class``)
     - pocq to rxreq
     - ``CLASS_W``
     - One cycle after ``release_valid`` from wflow.

jun_rxreq and jun_tx
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``rsp_valid``, ``rsp_ready``, ``rsp_flit``
     - rxreq to tx
     - ``rsp_flit_t``
     - Valid/ready from a four-deep FIFO. RetryAck, PCrdGrant and the NDERR
       Comp of an illegal opcode. tx alternates with entry responses when both
       wait.

jun_pocq and the pipeline
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``pass_valid``, ``pass_req``
     - pocq to sf, slc_tag, pass
     - ``pass_req_t``
     - P0.
   * - ``sf_held_ways``, ``slc_held_ways``
     - pocq to sf, slc_tag
     - way masks
     - P2 (compared in P1 and registered).
   * - ``entry_info``
     - pocq to pass, wflow, tx, snp, ras
     - ``req_info_t`` per entry
     - Flops written at allocation. pass samples it in P2.
   * - ``sf_victim_valid``, ``sf_victim_line``, ``sf_victim_free``
     - sf to pocq
     - per buffer entry
     - Level. ``free`` pulses as the entry leaves.
   * - ``sf_victim_pass_request``
     - sf to pocq
     - per buffer entry
     - Level.
   * - ``sf_victim_pass_grant_valid``, ``_index``
     - pocq to sf
     - index
     - PK.
   * - ``evict_valid``, ``evict_line``, ``evict_free``
     - slc_tag to pocq
     - per queue entry
     - Level. ``free`` pulses as the entry leaves.

jun_sf, jun_slc_tag and jun_pass
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``lookup_valid``, ``lookup``, ``victim_match``, ``victim_match_index``,
       ``victim_full``
     - sf to pass
     - ``sf_lookup_t``
     - P3, registered at the end of P2.
   * - ``lookup_valid``, ``lookup``, ``evict_match``, ``evict_match_index``,
       ``evict_full``
     - slc_tag to pass
     - ``tag_lookup_t``
     - P3, registered at the end of P2.
   * - ``sf_cmd_*`` (write, touch, way, entry, victim push, victim replay,
       replay wait on an eviction entry)
     - pass to sf
     - ``sf_way_t``
     - P3. The row is written at the end of P3.
   * - ``tag_cmd_*`` (write, touch, way, state, line, eviction push)
     - pass to slc_tag
     - ``slc_state_e``
     - P3. Both copies are written at the end of P3.

A replayed pass sends no write command. An array that found an error still
rewrites the corrected row in P3.

jun_pass, jun_pocq and jun_wflow
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``pass_done_valid``, ``_kind``, ``_entry``, ``_replay``
     - pass to pocq, wflow
     - ``pass_kind_e``
     - P3.
   * - ``pass_done_blocked``, ``_blocked_evict``, ``_blocked_index``
     - pass to pocq
     - buffer index
     - P3. The entry waits until that buffer entry leaves.
   * - ``pass_done_sf_held_*``, ``pass_done_slc_held_*``
     - pass to pocq
     - set and way
     - P3. The record is written at the end of P3.
   * - ``result_valid``, ``result``
     - pass to wflow
     - ``pass_result_t``
     - P3. wflow registers it and the entry acts on it one cycle later.

jun_wflow and jun_pocq
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``release_valid``, ``release_entry``
     - wflow to pocq
     - ``ENTRY_W``
     - Registered, the cycle after the release arbiter picks the entry.
   * - ``second_pass_request``, ``second_pass_kind``
     - wflow to pocq
     - per entry, ``PASS_UNDO`` or ``PASS_PLACE``
     - Level.
   * - ``second_pass_grant_valid``, ``_entry``
     - pocq to wflow
     - ``ENTRY_W``
     - PK.
   * - ``dbid_ord_request``, ``stream_pred_observed``
     - pocq to wflow
     - per entry
     - Level.
   * - ``dbid_ord_sent_*``, ``observed_*``
     - wflow to pocq
     - ``ENTRY_W``
     - One cycle after the TXRSP grant of DBIDRespOrd or of an ordered Comp.

jun_wflow and jun_tx
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``rsp_request``, ``rsp_opcode``, ``rsp_resp_err``, ``rsp_resp``
     - wflow to tx
     - per entry
     - Level, from registered entry state. One response offered at a time.
   * - ``rsp_grant_valid``, ``rsp_grant_entry``
     - tx to wflow
     - ``ENTRY_W``
     - Same cycle as the pick. The flit leaves the next cycle.
   * - ``dat_request``, ``dat_resp``, ``dat_resp_err``
     - wflow to tx
     - per entry
     - Level.
   * - ``dat_grant_valid``, ``dat_grant_entry``
     - tx to wflow
     - ``ENTRY_W``
     - Pick cycle. Beat 0 is read from dbuf the next cycle.
   * - ``dat_done_valid``, ``dat_done_entry``
     - tx to wflow
     - ``ENTRY_W``
     - The cycle after beat 1 is handed to the link.

jun_snp, jun_wflow and jun_dbuf
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``ack_valid``, ``ack_flit``
     - snp to wflow
     - ``rsp_flit_t``
     - Two cycles after the RXRSP flit.
   * - ``wdata_valid``, ``wdata_flit``
     - snp to wflow
     - ``dat_flit_t``
     - Two cycles after the RXDAT flit.
   * - ``own_write_valid``, ``own_write``
     - wflow to snp
     - ``dbuf_write_t``
     - Same cycle as ``wdata_valid``, for a checked beat.
   * - ``dbuf_write_valid``, ``dbuf_write``
     - snp to dbuf RXDAT port
     - ``dbuf_write_t``
     - Registered. Carries either a snoop beat or the own write, three cycles
       after the RXDAT flit.
   * - ``zero_valid``, ``zero_line``, ``zero_done``
     - wflow to snp, snp to wflow
     - ``ENTRY_W``
     - Held until ``zero_done``. The two zero beats of a Write Zero placed in
       the SLC take the slots of RXDAT pops, and ``zero_done`` comes with the
       second.
   * - ``full``
     - dbuf to wflow
     - per line
     - Level, every byte of both beats present.
   * - ``line_clear_valid``, ``line_clear_line``
     - top to dbuf
     - line
     - ``alloc_valid`` and ``alloc_entry``, which empty the line.

jun_sf, jun_snp and jun_tx
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``victim_snoop_valid``, ``_ready``, ``_line``, ``_targets``,
       ``_opcode``, ``_id``
     - sf to snp
     - SnpCleanInvalid, id 64 to 71
     - Valid/ready.
   * - ``victim_done_valid``, ``_id``, ``_dirty``
     - snp to sf
     - line
     - Two cycles after the last response is taken, later when several
       snoops complete together.
   * - ``snp_valid``, ``snp_ready``, ``snp_flit``
     - snp to tx
     - ``snp_flit_t``
     - Valid/ready from a four-deep queue.

``jun_snp`` also has a transaction snoop port (``snoop_req_*``) and its
completion (``snoop_done_*``). The top ties them off.

jun_wflow and jun_sn
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``sn_req_valid``, ``sn_req_ready``, ``sn_req``
     - wflow to sn
     - ``sn_req_t``
     - Valid/ready. The flit is on SN TXREQ the cycle after the handshake.
   * - ``sn_event_valid``, ``_kind``, ``_owner``, ``_resp_err``
     - sn to wflow
     - ``sn_event_e``
     - One per cycle. The top encodes the kind from ``event_comp``,
       ``event_dbid_notice``, ``event_data_notice`` and
       ``event_persist_notice``.
   * - ``sn_read_done_*``
     - sn to wflow
     - owner, RespErr
     - Slot completion with both read beats in the line.
   * - ``sn_write_read_*``
     - sn to wflow
     - owner
     - Any other slot completion.
   * - ``victim_release_valid``, ``_index``
     - wflow to sf
     - buffer index
     - Registered, once the victim line's move has completed.

jun_wflow, jun_slc_tag and jun_slc_data
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``slc_req_valid``, ``_ready``, ``_write``, ``_set``, ``_way``,
       ``_line``
     - wflow, slc_tag to slc_data
     - set, way and dbuf line
     - Valid/ready. Eviction reads from slc_tag win the top mux.
   * - ``done_valid``, ``done_line``, ``done_write``, ``done_uncorrectable``
     - slc_data to wflow, slc_tag
     - one slot per bank and one for reads
     - Write slot the cycle after the bank write. Read slot two cycles after
       the last fill beat. The top turns read completions of lines 72 to 79
       into ``data_read_done`` for slc_tag.

jun_slc_data and jun_dbuf
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``fill_valid``, ``fill_ready``, ``fill``
     - slc_data to dbuf fill port
     - ``dbuf_write_t``, source FILL
     - Valid/ready. Beat 0 then beat 1, from three cycles after the bank read.
   * - ``store_req_valid``, ``_ready``, ``_line``, ``_beat``
     - slc_data to dbuf
     - line and beat
     - Valid/ready.
   * - ``store_rsp_valid``, ``store_rsp``
     - dbuf to slc_data
     - ``dbuf_beat_t``
     - Two cycles after the request is taken.

jun_tx, jun_sn and jun_dbuf
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``dbuf_read_valid``, ``_ready``, ``_line``, ``_beat``,
       ``dbuf_read_data``
     - tx and dbuf
     - ``dbuf_beat_t``
     - Data two cycles after the request is taken. tx relies on the fixed
       latency (``DBUF_READ_LATENCY``).
   * - ``dbuf_read_*``, ``dbuf_read_rsp_valid``
     - sn and dbuf
     - ``dbuf_beat_t``
     - Same, for write data to SN TXDAT.
   * - ``dbuf_write_valid``, ``dbuf_write``
     - sn to dbuf SN RXDAT port
     - ``dbuf_write_t``, source FILL
     - Registered, the cycle after the beat is matched to a live slot.

jun_slc_tag and jun_sn
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``evict_write_valid``, ``_ready``, ``_index``, ``_line``, ``_reissue``
     - slc_tag to sn
     - queue index
     - Valid/ready. The write-back reads dbuf line 72 + index.
   * - ``evict_done_valid``, ``_index``, ``_error``
     - sn to slc_tag
     - queue index
     - Slot completion.

jun_sn, jun_ras and jun_regs
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``wait_start``, ``wait_stop``
     - sn to ras
     - per slot
     - Pulses, one cycle after the wait begins or ends.
   * - ``wait_abort``
     - ras to sn
     - per slot
     - Pulse at the ``wdog_limit``-th tick boundary after the wait starts.
   * - ``mode``, ``alloc_policy``
     - regs to pass
     - ``mode_t``, ``alloc_policy_t``
     - Level, sampled in P2.
   * - ``qos_reserve``
     - regs to rxreq
     - 8 bits per class
     - Level.
   * - ``wdog_tick``, ``wdog_limit``, ``resperr_map``, ``irq_enable``
     - regs to ras
     - fields
     - Level.
   * - ``sn_error_poison``
     - regs to sn
     - bit
     - Level.
   * - ``record_index``, ``record_clear``, ``irq_status_clear``,
       ``ce_count_clear``
     - regs to ras
     - fields
     - APB access cycle.
   * - ``record_valid``, ``record_overflow``, ``record``, ``irq_status``,
       ``ce_count``, ``irq_err``
     - ras to regs
     - ``err_report_t`` and fields
     - Level.

Error reports reach ``jun_ras`` through ``jun_hn_errors``. rxreq (one slot),
wflow (five), snp (three) and sn (four) send ``err_report_t`` records. sf,
slc_tag, slc_data and dbuf (three parity slots and four SECDED slots) send raw
reports, which ``jun_hn_errors`` turns into records with the line address.

Data path
=========

Every line of data passes through ``jun_dbuf``. Lines 0 to 63 belong to
tracker entries, 64 to 71 to SF victim-buffer entries and 72 to 79 to
eviction-queue entries.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Writer port
     - Driven by
     - Contents
   * - RXDAT (port 0)
     - jun_snp
     - Own write data or a Write Zero line (source OWN), or snoop data (source
       SNOOP, line = snoop TxnID)
   * - SN RXDAT (port 1)
     - jun_sn
     - Memory read data (source FILL, line = slot owner)
   * - Fill (port 2)
     - jun_slc_data
     - SLC line reads (source FILL), with backpressure

Readers are TXDAT (jun_tx), SN TXDAT (jun_sn) and SLC writes (jun_slc_data).
Each bank grants one reader per cycle in round robin.

Merge and visibility:

* Each byte keeps a rank: empty, FILL, SNOOP, OWN. A beat takes a byte when it
  enables it and its rank is at least the stored rank, so equal ranks let the
  later beat win. Ports in one cycle apply in port order.
* The line's ranks are cleared in the cycle after its entry is allocated.
* A beat offered at cycle *t* is merged at *t* + 1, held in the push register
  at *t* + 2 and queued for its bank from *t* + 3. A read is admitted to a bank
  only while its queue is empty and no push for it is registered, so a read
  taken at *t* + 2 or later returns the beat and a read taken earlier does
  not.
* Every queued write is a read-modify-write of the 292-bit row, because the
  macros have no write mask. Kept words are SECDED-checked and a double error
  poisons the word.
* Parity is checked per byte on the RXDAT and SN RXDAT ports. A bad byte
  poisons its 64-bit word and is reported. RN data with RespErr DERR or NDERR
  is poisoned in every word of the beat. SN read data with an error is
  poisoned only when ``sn_error_poison`` is set.
* Readers get the bytes present, poison and parity rebuilt from the corrected
  data.

``jun_slc_data`` keeps one four-deep request FIFO per bank and serves it in
order, so a read queued behind a write to the same line sees that write.

* A write at the head waits for its line. One line at a time is fetched from
  dbuf (beat 0, then beat 1), round robin over the banks whose head is a write.
  The bank writes once both beats are in.
* A read issues when the bank is idle and its return register is free. The
  words are checked, corrected and sent to the fill port as beat 0 then
  beat 1.
* A bank takes one access every other cycle.

Index functions and identifiers
===============================

The identifier rules are those of the interface specification, section
Identifiers the slice fills. The table adds how the units choose them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Rule as built
   * - SF set
     - ``line_addr[log2(sf_sets)-1:0]``, bank ``set[3:0]``
   * - SLC set
     - ``addr[14:6]``, tag bank ``set[2:0]``, data bank ``set[1:0]``
   * - dbuf bank
     - ``{beat, line[0]}``, row ``line[6:1]``
   * - DBID
     - tracker entry index, lowest free entry first
   * - Snoop TxnID
     - tracker entry (0 to 63), or 64 plus the victim-buffer index (64 to 71).
       Snoop data is written to the dbuf line of the same number. One snoop
       per ID is outstanding.
   * - SN TxnID
     - ``{generation[2:0], slot[4:0]}`` (``sn_txn_id_t``). The lowest free slot
       is taken. The generation runs 2 to 7 and moves on when the slot's
       completion is reported, after normal completion or abort.
   * - SN request ReturnNID, ReturnTxnID
     - the requester's for a direct request, else ``hn_node_id`` and the SN
       TxnID. Eviction write-backs are cacheable full lines with QoS zero.

Latency of an unloaded WriteUniqueFull
======================================

The request is snoopable, cacheable and allocating with EWA set, misses in the
SF and the SLC, and runs with the reset mode and allocation registers. Cycle c0
is the RXREQ flit, and d0 is beat 0 on RXDAT with beat 1 in d1.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Cycle
     - Unit
     - Event
   * - c0
     - link
     - Flit enters the RXREQ FIFO.
   * - c1
     - rxreq, pocq
     - Decode and accept, entry 0 allocated with the CAM compare, direct load
       into the pick register.
   * - c2
     - sf, slc_tag
     - P0, bank addresses, RAM read at the end of the cycle.
   * - c3
     - sf, slc_tag, pocq
     - P1, rows captured, held-way compare.
   * - c4
     - sf, slc_tag, pass
     - P2, SF and SLC miss, victim way chosen, entry read.
   * - c5
     - pass
     - P3, SLC way allocated dirty (``PLACE_SLC``), tag row written. An SF miss
       writes no SF row.
   * - c6
     - wflow
     - Result registered, entry owes CompDBIDResp and expects data.
   * - c7
     - wflow, tx
     - ``rsp_request``, grant, flit register loaded.
   * - c8
     - tx
     - CompDBIDResp on TXRSP, seven cycles after acceptance.
   * - d2
     - snp, wflow
     - Beat 0 routed and checked, own write sent (beat 1 in d3).
   * - d3
     - dbuf
     - Beat 0 on the RXDAT port (beat 1 in d4).
   * - d5
     - wflow
     - Both beats seen, SLC write placed.
   * - d6
     - wflow, slc_data
     - SLC write request taken by the bank FIFO.
   * - d7
     - slc_data, dbuf
     - Beat 0 read from dbuf (beat 1 in d8), data back in d9 and d10.
   * - d11
     - slc_data
     - Bank write.
   * - d12
     - slc_data, wflow
     - Write completion.
   * - d14
     - wflow, pocq
     - ``release_valid``, entry freed at the end of the cycle.
   * - d15
     - rxreq
     - ``released_valid``, class counters updated.

Differences from the specification
==================================

The following is what the built units show in their ports and comments.

* ``jun_pass`` completes with NDERR, and changes no SF or SLC state, every
  request that would snoop another RN (an imprecise-set miss included), every
  Immediate Write with CMO, MakeReadUnique, and every dataless request other
  than MakeUnique and Evict. A CopyBack with CMO
  completes its write with OK and its dirty data is placed by a place pass,
  but its CompCMO or Persist carries NDERR.
* There is no exclusive monitor. An exclusive WriteNoSnp completes with OK and
  writes nothing. Exclusive reads are served as plain reads.
* Transaction snoops are not issued. The only snoops sent are the
  back-invalidations of the SF victim buffer (SnpCleanInvalid).
* The SLC data array has no scrubber, and ``SCRUB_INTERVAL`` has no effect.
* A byte with bad parity always poisons its word, because
  ``POISON_POLICY.parity_poison`` has no reader.
* ``RESPERR_MAP`` is decoded by ``jun_ras``, but no unit takes its RespErr from
  it. Completions carry NDERR for an unsupported request, DERR for a poisoned
  or uncorrectable SLC read, and otherwise the worst RespErr from the SN.
* Waits on RNs are not timed, so no RN timeout is recorded.
* ``jun_wflow`` has no input for an aborted SN request. A wait aborted by the
  watchdog frees the slot but does not complete the transaction.
* A failed downstream write is not reissued (``req_reissue`` is tied low), and
  no unit returns a twice-failed eviction line to the SLC (``putback_done`` is
  tied low).
* No combined write and CMO is sent downstream, so the SN's CompCMO is not
  passed to ``jun_wflow``.
