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
              (monitor)   ^     ^   ^   ^         jun_sf            |                   | |
                 ^  |     |     |   |   |         jun_slc_tag       |                   | |
                 |  |     |     |   |   +------ pass outcome -------+                   | |
                 |  |     |     |   +---------- release, second passes -----------------+ |
                 |  |     |     +-- put-back requests and grants -- jun_slc_tag           |
                 |  +-- monitor result (P3) --> jun_pass                                  |
                 +----- monitor update (P3) <-- jun_pass result                           |
                 v                                                                        |
    TXRSP <-- jun_tx <--------------- responses, CompData requests -----------------------+
    TXDAT <--    ^                                                                        |
    TXSNP <--    +-- snoops -- jun_snp <-- back-invalidations -- jun_sf                   |
                                ^  |  ^                                                   |
                                |  |  +-- transaction snoops, snoop completions ------> jun_wflow
              RXRSP, RXDAT -----+  +-- CompAck, write data -------------------------> jun_wflow
                                                                                          |
    SN TXREQ, SN TXDAT <-- jun_sn <-- SN requests ----------------------------------------+
    SN RXRSP, SN RXDAT --> jun_sn --> SN events, slot completions, aborts -----------> jun_wflow

    jun_snp (RXDAT port) ---------+                                +--> jun_tx (TXDAT)
    jun_sn (SN RXDAT port) -------+--> jun_dbuf, 80 lines, 4 banks +--> jun_sn (SN TXDAT)
    jun_slc_data (fill port) -----+                                +--> jun_slc_data (SLC writes)

    jun_wflow (SLC reads, writes), jun_slc_tag (eviction reads, put-back writes)
        --> jun_slc_data, 4 banks, patrol scrubber
    jun_slc_tag (eviction write-backs and their reissue) <--> jun_sn

    APB4 --> jun_regs <--> jun_ras <-- jun_hn_errors <-- error reports of every unit
                           ^  ^  |
                           |  |  +--> mapped RespErr per error type (jun_pass, jun_wflow)
                           |  +-----> SN wait start, stop and abort (jun_sn)
                           +--------- RN wait start and stop (jun_wflow)

``jun_snp`` holds the RXRSP and RXDAT receivers. It routes CompAck and write
data to ``jun_wflow`` and writes snoop data into the buffer itself.
``jun_slc_tag`` holds the eviction queue and ``jun_sf`` the victim buffer.
The exclusive monitor (``jun_rxreq_excl``) is placed inside ``jun_rxreq``,
because it shares the tracker's request view, but it is looked up and updated
from the request pipeline.

The units are split into the modules below. Every module not listed here is
a whole unit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Parts
   * - ``jun_rxreq``
     - ``jun_rxreq_excl`` (exclusive monitor), ``jun_rxreq_retry`` (retry queue,
       overflow and credits per pair, its queue a ``jun_fifo_head``), and the
       RXREQ receive buffer, a ``jun_link_rx`` with ``HEAD_REGISTER`` set, whose
       ``jun_fifo_head`` holds the head flit in a register
   * - ``jun_pocq``
     - ``jun_pocq_pick`` (PK arbiter, hazard filter, init sweep), ``jun_pocq_held``
       (held SF and SLC ways of tracker entries, SF victim lines and put-back lines)
   * - ``jun_pass``
     - ``jun_pass_sf`` (SF way value, write and replay of a full set), ``jun_pass_flow``
       (flow table: pass result, SF and tag changes of each pass kind)
   * - ``jun_sf``
     - ``jun_sf_victim`` (victim buffer), ``jun_lookup_check``
   * - ``jun_slc_tag``
     - ``jun_slc_tag_store`` (tag banks, held write, checked read and its bypass) with
       ``jun_lookup_check``, ``jun_slc_tag_evict`` (eviction queue, reissue, put-back)
   * - ``jun_slc_data``
     - ``jun_slc_scrub`` (patrol scrubber)
   * - ``jun_wflow``
     - ``jun_wflow_entry`` per tracker entry with its ``jun_wflow_offer`` (response
       choice), ``jun_wflow_place`` (placement and CMO write choice) and
       ``jun_wflow_sn_next`` (SN events), ``jun_wflow_rx`` (write data and CompAck
       checks), ``jun_wflow_down`` (SN and SLC request ports), ``jun_wflow_snoop_req``
       (snoop and zero-line requests), ``jun_wflow_victim`` (SF victim line moves),
       ``jun_wflow_errors`` (protocol error reports)
   * - ``jun_snp``
     - ``jun_snp_collect`` (snoop response rows per snoop id)
   * - ``jun_sn``
     - ``jun_sn_slot`` per slot, ``jun_sn_issue`` (slot choice and SN TXREQ),
       ``jun_sn_rx`` (SN receive links and message match), ``jun_sn_txdat``,
       ``jun_sn_wait`` (watchdog waits, aborts and their cancels), ``jun_sn_event``
       (response and late Comp events), ``jun_sn_put_back``, ``jun_sn_report`` (slot
       completions, retry and failure records), ``jun_sn_errors``, two
       ``jun_link_rx_stage``
   * - ``jun_ras``
     - ``jun_ras_wdog`` with ``jun_ras_timer`` (SN and RN wait timers)
   * - ``jun_dbuf``, ``jun_tx``
     - ``jun_dbuf_bank``, ``jun_tx_arb``

Some modules are shared by several units:

* ``jun_lookup_check`` does P1 and P2 of a tag array lookup (row select, syndrome,
  SECDED correction of every way) for ``jun_sf`` and ``jun_slc_tag``.
* ``jun_buffer_queue`` (entry allocation, stored lines, line compare) and
  ``jun_buffer_offer`` (round robin over ready entries, held until taken) are used by
  both the SF victim buffer and the eviction queue.
* ``jun_link_rx_stage`` is a credited receiver followed by a register stage for the
  popped flit. ``jun_sn`` uses it on SN RXRSP and SN RXDAT.
* ``jun_ram_backdoor.svh`` is included in the body of both RAM wrappers and gives the
  testbench read, write and bit-flip access to every array in simulation.

``jun_lookup_check``, ``jun_buffer_queue`` and ``jun_buffer_offer`` are kept in
``rtl/units``, the other two in ``rtl/common``.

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
       passes, victim-buffer passes and put-back passes, filtered by the hazard rule below. When
       no arbitrated candidate is eligible, a newly allocated entry with no
       address hazard loads the pick register directly. An entry that is not
       loaded directly turns ready one cycle after its allocation, because the
       ready vector is computed from the entries before allocation. The winner
       is registered as a ``pass_req_t``.
   * - P0
     - The pick register drives the SF bank and both tag-copy bank addresses.
       The RAMs read at the clock edge that ends P0. Init passes read nothing.
   * - P1
     - The addressed rows are captured at the end of P1. ``jun_pocq_held``
       compares the pass's SF and SLC sets against the held-way records. The
       monitor reads the entry's requester, LPID and opcode for a request pass.
   * - P2
     - SECDED check and correction, tag compare, pLRU victim choice with the
       held-way masks, and the line compare against the victim buffer and the
       eviction queue. ``jun_pass`` reads the entry's ``req_info_t`` and the
       mode and allocation registers. The monitor compares the agent and the
       line against its entries, with the writes of the pass in P3 folded in.
       Lookups are registered at the end of P2.
   * - P3
     - ``jun_pass`` decides, with the monitor result (``excl_result``) as an
       input. The SF row is written at the edge that ends P3. The tag row is
       registered there and stored in both copies in P4, or up to three cycles
       later in a held slot when a P0 read has its bank. A read of the same set
       that would miss the held row takes it from the slot in P2. Rows are always
       written whole. The pass result goes to ``jun_wflow`` and the
       outcome (replay, block, held ways) to ``jun_pocq``. The monitor is
       written at the same edge when the request pass is not replayed.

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
victim-buffer pass, put-back pass, direct load or init set) is therefore held in
PK when:

* its SF set or SLC set equals that of the pass in P0 or in P1, or
* its SF bank (``set[3:0]``) or tag bank (``slc_set[2:0]``) equals that of the
  pass in P2, whose write meets its read.

The pass in P3 writes before the candidate reads and is not compared. The
round-robin turn stays with a held requester until it is picked, and the lowest
eligible requester takes the cycle meanwhile. A requester that starts to want a
pass in that time does not take the turn, even if it comes earlier in the
round. The turn arbiters see the requests through a mask register with one bit
per requester, which holds the waiting holder alone, or all ones when no holder
waits. The turn is kept in two levels, over groups of eight and within the
group.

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

Exclusive monitor
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``pass_valid``, ``pass_req``
     - pocq to rxreq
     - ``pass_req_t``
     - P0. Only request passes are looked up.
   * - ``entry_info``
     - pocq to rxreq
     - ``req_info_t`` per entry
     - Read in P1 for the requester, LPID, opcode and Excl bit.
   * - ``excl_result``
     - rxreq to pass
     - ``excl_result_t`` (load, store, hit)
     - P3, registered at the end of P2.
   * - ``excl_update``
     - top to rxreq
     - bit
     - P3, ``result_valid`` of a request pass, so a replayed pass writes
       nothing.

The monitor holds ``excl_entries`` entries of agent (RN and LPID) and line. An
exclusive load sets the agent's entry, or a free one, or else replaces the oldest.
A passing exclusive store clears its own entry. A failing exclusive store sets its
own entry, so the next attempt can pass. A store of another agent (a unique read,
CleanUnique, MakeUnique, an Immediate Write or a Write Zero) clears every entry of
the line but its own. Clears are applied before the set, so a load that clears may
take the entry it has freed.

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
   * - ``putback_request``
     - slc_tag to pocq
     - per queue entry
     - Level, while a twice-failed line in the queue waits for its put-back pass
       and no older line of its set waits.
   * - ``putback_grant_valid``, ``_index``
     - pocq to slc_tag
     - queue index
     - PK. The pass runs as ``PASS_PUTBACK`` on the entry's line.

A victim-buffer pass or a put-back pass that takes an SLC way records it in
``jun_pocq_held`` at the end of P3. The way stays masked from victim choice until
the buffer or queue entry leaves (``sf_victim_free``, ``evict_free``), so no
allocation takes it before the line's data is written.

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
       ``evict_full``, ``evict_nearly_full``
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

A put-back pass writes the line in the ``SLC_POISONED`` state into the way that
hits it, if any. Otherwise it allocates a way among the ways that are neither held
nor poisoned, and a dirty victim goes to the eviction queue. It replays while every
way is held or the eviction queue is full. Any other pass that evicts a dirty line
replays while at most one entry is free (``evict_nearly_full``), so the last entry is
kept for put-back victims. When no way can take the line it is
dropped, and the eviction entry is freed. A put-back pass sends no result to
``jun_wflow``.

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
     - P3. The record is written at the end of P3. A request pass records the SF
       way it hits or allocates, whether or not it writes the row, and the SLC
       way it hits or allocates, except a clean copy whose data is left to a place
       pass. Later passes of the entry record the way they read, fill or place
       into. A record is cleared only by the release.
   * - ``result_valid``, ``result``
     - pass to wflow
     - ``pass_result_t``
     - P3. wflow registers it and the entry acts on it one cycle later.

A request pass leaves a poisoned SLC copy as it is under a write or a CMO to memory
(tag touched, way held, nothing read), because only the data that comes can tell
whether a full line replaces it. Once the data is in, the entry asks for a place
pass whose kind (``place_pass_e``) says what the pass judges:

* ``PLACE_PASS_DIRTY``, a write without a CMO. A full buffer line, the requester's
  data over any dirty snoop data, replaces the copy (``TAG_HIT_DIRTY``), and a
  partial one merges into it poisoned (``slc_merge_poisoned``).
* ``PLACE_PASS_POISON_CMO``, a CMO to memory with no clean snoop data in the
  buffer, or with a full dirty snoop line. A full buffer line replaces the copy,
  which is left clean or invalidated for the CleanInv forms, and the entry then
  writes the line down with the CMO. Otherwise the bytes merge into the copy and
  the entry sends nothing down.
* ``PLACE_PASS_POISON_OWN`` and ``PLACE_PASS_POISON_MERGE``, the same when clean
  snoop data, which is no data of the flow, fills bytes of the buffer. A full-line
  request whose data came replaces the copy, and anything else merges.

The pass returns ``cmo_poison_copy`` to tell the entry whether the copy stays
poisoned. A persist CMO over a poisoned copy plans its Persist from Home at the
request pass, and the entry drops that plan when the line goes down, because the
SN then sees the CMO.

A CopyBack with a TagOp other than Invalid is a write-through case. On a hit its
UD_PD data goes down by a ``PLACE_PASS_THROUGH`` place pass with any dirty copy
merged under it, and the copy is invalidated. Data with another Resp is dropped
with its tags, and any dirty snoop data kept beside it goes down with TagOp
Invalid, because ``sn_own_data`` follows the request's flow and Resp, not the
``copy_back`` flag that a place pass clears.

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
     - Level, every byte of both beats present and none of them memory data.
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

jun_wflow and jun_snp
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``snoop_req_valid``, ``_ready``, ``_entry``, ``_opcode``, ``_targets``,
       ``_line``, ``_ns``, ``_qos``, ``_ret_to_src``
     - wflow to snp
     - snoop TxnID = entry
     - Valid/ready.
   * - ``snoop_done_valid``, ``_entry``, ``_data``, ``_dirty``, ``_partial``,
       ``_poisoned``
     - snp to wflow
     - ``ENTRY_W``
     - When the snoop of that entry has completed.
   * - ``snoop_full``
     - wflow to snp
     - per entry
     - Level.

``jun_snp_collect`` keeps one row per snoop id with the beats taken or dropped
and the SnpResps received.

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
       ``tag_op`` is the requester's on a DWT write and on a write form sent
       while the entry holds the requester's data (``sn_own_data``), and Invalid
       otherwise. Match counts only on a plain Immediate write.
   * - ``sn_event_valid``, ``_kind``, ``_owner``, ``_resp_err``
     - sn to wflow
     - ``sn_event_e``
     - One per cycle. The top encodes the kind from ``event_comp``,
       ``event_dbid_notice``, ``event_data_notice`` and
       ``event_persist_notice``, and drops an event of none of these (a
       DBIDResp to Home, a CompCMO, or a Comp taken before the write data
       left, whose late Comp event follows).
   * - ``sn_read_done_*``
     - sn to wflow
     - owner, RespErr
     - Slot completion with both read beats in the line.
   * - ``sn_write_read_*``
     - sn to wflow
     - owner
     - Any other slot completion.
   * - ``sn_abort_valid``, ``_owner``, ``_dbid_notice``, ``_data_notice``
     - sn to wflow
     - owner
     - Slot completion with ``done_aborted`` set, with the SnNotices the slot
       received before the abort.
   * - ``sn_done_comp_arrived``
     - sn to wflow
     - level
     - With ``sn_abort_valid`` and ``retry_valid``. The slot took the SN's Comp
       or CompDBIDResp, whether or not it counted as the Comp yet.
   * - ``sn_ack_live``, ``sn_ack_line``
     - sn to wflow
     - line
     - Same cycle as the RXRSP flit. An SN slot is live under the flit's whole
       TxnID, generation included, and holds that line. A CompAck of 64 or more
       that names no live slot is reason 5.
   * - ``dbuf_poison_valid``, ``_line``
     - wflow to dbuf
     - line
     - Same cycle as ``sn_abort_valid``, for a read that waited on the SN and
       got no data SnNotice.
   * - ``dbuf_merge_poison_valid``, ``_line``
     - wflow to dbuf
     - line
     - The cycle after the pass result of a merge into a poisoned SLC copy
       (``slc_merge_poisoned``).
   * - ``retry_valid``, ``_owner``, ``_resp_err``, ``_aborted``
     - sn
     - owner
     - Slot report of the first failure of a write of Home's data, in place
       of its completion.
   * - ``put_back_valid``, ``_owner``, ``_line``
     - sn to slc_tag
     - owner, line
     - Level request after the second failure, held until ``put_back_done``.
   * - ``put_back_done``
     - slc_tag to sn
     - pulse
     - The cycle after the line's eviction-queue entry leaves, written or
       dropped.
   * - ``victim_release_valid``, ``_index``
     - wflow to sf
     - buffer index
     - Registered, once the victim line's move has completed.

On an aborted wait ``jun_wflow`` sends the requester what the SN still owed, with
the RespErr mapped for a time-out. A direct read without a data SnNotice gets
CompData from Home, whose buffer line reads as poisoned from the cycle after the
abort. A DWT write without a DBIDResp SnNotice gets DBIDResp from Home, and its data
is taken and dropped before Comp. A CMO that waited on the aborted request is not
sent afterwards.

A write whose SN request carried the requester's TagOp Match and ReturnNID (a DWT
write, or a write-through with Match) owes the requester a TagMatch when the wait
for the SN's Comp is aborted before its Comp or CompDBIDResp arrived
(``sn_done_comp_arrived``), because the SN sends TagMatch with either. The
abort reaches the entry as ``sn_abort_valid`` for a DWT write and as ``retry_valid``
with ``retry_aborted`` for a write of Home's data. The entry offers TagMatch after its
Comp, with ``resp`` 0b000 and the ``SN_TIMEOUT`` RespErr, and ``jun_tx`` sets
``tag_op`` Match on it.

An abort taken after a write's data has started leaves its beats on their way to
SN TXDAT, where they wait for credits as long as the SN holds them. The slot
meanwhile serves new requests, and its generation can come round to the aborted
write's. The slot therefore starts write data only once no beat of an earlier
write of the slot is still on its way, and a last beat counts as sent only for a
write whose data has started.

``jun_sn`` sends a failed write of Home's data again from its own slot
(``SLOT_RESEND``) with a new generation, a failed write being one that ends with
RespErr DERR or NDERR or whose wait was aborted. The resend is the write alone,
without DWT, with a combined CMO dropped and with TagOp Invalid. A Comp of the failed attempt still reaches
``jun_wflow`` as an SN event with its RespErr, and the resend passes on only the
messages it has not told already. The report of the first failure goes to
``retry_*`` in place of a completion, so the slot completion reaches ``jun_wflow``
only when the resend ends. A second failure parks the slot (``SLOT_PARK``) until
``put_back_done``, and no completion is sent for it. Eviction-queue writes are left out, because
``jun_slc_tag_evict`` reissues them itself (``evict_write_reissue``).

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
   * - ``bank_room``
     - slc_data to wflow
     - one bit a data bank
     - The bank's queue takes a request in this cycle. wflow makes a new grant
       only to a requester whose bank has room, and a held grant waits.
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
     - dbuf line
     - Valid/ready. One request reads both beats of the line, and ``_beat`` is
       held at 0.
   * - ``store_rsp_valid``, ``store_rsp``, ``store_rsp_upper``
     - dbuf to slc_data
     - ``dbuf_beat_t`` each
     - Beat 0 and beat 1 together, two cycles after the request is taken.

jun_tx, jun_sn and jun_dbuf
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 42

   * - Signals
     - Direction
     - Type
     - Timing
   * - ``dbuf_read_valid``, ``_ready``, ``_line``, ``dbuf_read_data``,
       ``dbuf_read_data_upper``
     - tx and dbuf
     - ``dbuf_beat_t``
     - Both beats of the line two cycles after the request is taken. tx relies
       on the fixed latency (``DBUF_READ_LATENCY``).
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

An eviction write that fails is sent again once from the buffered line, with
``evict_write_reissue`` set. If the reissue fails too, the entry requests a
put-back pass from ``jun_pocq``. After the pass has allocated a way the entry
writes its line into ``jun_slc_data`` (``data_read_putback``), and the top forces
the poison bit of every word the data array fetches for lines 72 to 79. The entry
blocks its line until the write completes (``data_putback_done_*``).

The cache write shares the read offer with the eviction reads, and the data banks
serve their requests in order. The way it writes may still hold a dirty victim whose
read is not yet requested, the pass's own victim or an earlier one of that way, so
the entry records the entries in the read state, and the victim pushed in the same
cycle, when its pass ends (``reads_ahead_q``). Each bit clears when that read is
taken, and the write is offered only once its mask is clear. Later victims cannot be
of the way, which ``jun_pocq_held`` keeps out of victim choice until the entry
leaves, so the write waits for at most seven reads and then one round of the offer.

A tracker or victim-buffer line that ``jun_sn`` parks (``put_back_valid``) takes a
free eviction-queue entry in a cycle with no victim push, straight in the put-back
state, and then follows the same path. Its cache write reads the owner's buffer
line, whose fetched words the top also forces poisoned, and its completion goes to
the entry (``owner_putback_write_done``) instead of ``jun_wflow``. The entry's way is
held in ``jun_pocq_held`` until the entry leaves, and ``jun_sn`` then gets
``put_back_done`` and releases the slot and the owner. One such line is served at a
time, and it is taken only while at least two entries are free.

A queue full of lines that wait for their put-back cannot stop, because every pass
other than a put-back leaves the last free entry alone. The put-back that takes it
moves to the store state at once and frees its own entry when its cache write is
done, without the SN, so a full queue always holds an entry that will free itself.
We keep the victim out of the put-back line's own entry, because the line's data is
still in that entry's buffer line while the victim must be read out of the way the
line overwrites. Sharing the entry would need a third buffer line.

A put-back pass can therefore wait a while for the last entry, and victims of the
same set evicted meanwhile can fail twice in turn. To keep them from taking the
set's last ways first, each entry records the older twice-failed lines of its set
when it enters the put-back state (``ahead_q``), and it requests its pass only when
none of them still waits. Lines of different sets are not ordered.

The assertions check that a full queue holds a put-back in its store states, that
no pass other than a put-back and no owner takes the last entry, and that a put-back
pass is never granted ahead of an older line of its set.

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
   * - ``rn_wait_start``, ``rn_wait_stop``
     - wflow to ras
     - per entry, three kinds (data, CompAck, snoop)
     - Pulses. ``jun_ras_wdog`` registers them, with its tick and limits,
       before its RN timers. A wait past the limit is recorded as RN_TIMEOUT
       and is not aborted.
   * - ``release_valid``, ``release_entry``
     - wflow to ras
     - entry number
     - The tracker release of ``jun_pocq``, also read by the watchdog.
   * - ``victim_free``
     - sf to ras
     - per victim buffer entry
     - Pulse in the cycle after the entry goes free.
   * - ``type_resp_err``
     - ras to pass, wflow
     - ``resp_err_e`` per error type
     - Level, decoded from ``RESPERR_MAP``. The top passes the poison, SN NDERR,
       SN DERR and SN time-out values on as ``resperr_map``.
   * - ``scrub_interval``, ``parity_poison``
     - regs to slc_data, dbuf
     - fields
     - Level.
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
reports, which ``jun_hn_errors`` turns into records with the line address. A data
array report from the scrubber (``error_scrub``) carries address zero.

``jun_ras_wdog`` numbers its RN waits as snoop IDs: the three waits of each
tracker entry, then one snoop response wait for each SF victim buffer entry (64
to 71). ``jun_hn`` takes the back-invalidation starts and stops from the
handshakes of ``jun_snp`` (``victim_snoop_valid`` with ``victim_snoop_ready``, and
``victim_done_valid``) and registers them, as ``jun_sn`` does with its SN waits,
so they reach the RN timers without the watchdog's own stage.

The watchdog copies the line and requester of an owner from ``entry_info`` (or the
line from the victim buffer) in the cycle one of its waits ends, and the report
carries that copy. An entry released at the ending tick boundary still holds its
request for two more cycles, and a victim buffer entry its line for one, so the
copy is always of the transaction that waited. While an owner released since its
wait ended still has a report pending, a wait that ends on it is dropped and
raised as an overflow, so the copy is never overwritten by a later transaction.

jun_slc_data and its scrubber
-----------------------------

``jun_slc_scrub`` walks the data rows once the init sweep has ended, one row every
``scrub_interval`` cycles (zero turns it off). It locks the bank it reads, so the
bank takes no other access from the read to the write-back. A single-bit error is
corrected and written back, and a word that cannot be corrected is written back
poisoned over its stored bits. One report per beat with errors is held until
``jun_slc_data`` takes it.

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
     - Own write data or a Write Zero line (source OWN), CopyBack data that its
       Resp drops (source DROP), or snoop data (source SNOOP, line = snoop TxnID)
   * - SN RXDAT (port 1)
     - jun_sn
     - Memory read data (source FILL, line = slot owner)
   * - Fill (port 2)
     - jun_slc_data
     - SLC line reads (source FILL), with backpressure

Readers are TXDAT (jun_tx), SN TXDAT (jun_sn) and SLC writes (jun_slc_data).
TXDAT and the SLC reader read a whole line a request, and because the two beats
of a line sit in different banks, both are read in the same cycle. SN TXDAT
reads one beat a request. The two banks that hold the beats of one line
(``line[0]``) form a pair with one round-robin arbiter, which grants one reader
a cycle both of its banks, or the one bank of a beat read. A round robin per
bank would let two line readers each hold one bank of the pair in every cycle,
so that neither was taken.

Merge and visibility:

* Each byte keeps a rank: empty, FILL, SNOOP, OWN. A beat takes a byte when it
  enables it and its rank is at least the stored rank, so equal ranks let the
  later beat win. Ports in one cycle apply in port order.
* A DROP beat takes no byte. It is only checked for parity and poison, which
  are logged. The wflow sends CopyBack data as DROP unless it carries UD_PD, or
  carries UC or SC into a way allocated for it, so that clean data never
  replaces a dirty or poisoned byte held at Home.
* The line's ranks are cleared in the cycle after its entry is allocated.
* A beat offered at cycle *t* is merged at *t* + 1, held in the push register
  at *t* + 2 and queued for its bank from *t* + 3. A read taken at *t* + 2 or
  later returns the beat and a read taken earlier does not.
* A beat that keeps no stored byte of its row (every byte of the beat is taken,
  or nothing was present) is written without reading the row. Any other beat
  is a read-modify-write of the 292-bit row, because the macros have no write
  mask. Kept words are SECDED-checked and a double error poisons the word.
* Parity is checked per byte on the RXDAT and SN RXDAT ports. A bad byte is
  reported, and it poisons its 64-bit word while ``parity_poison`` is set. RN data with RespErr DERR or NDERR
  is poisoned in every word of the beat. SN read data with an error is
  poisoned only when ``sn_error_poison`` is set.
* Readers get the bytes present, poison and parity rebuilt from the corrected
  data.
* A FILL byte is memory data unless the fill port has written a byte of its
  beat since the line was cleared. Memory and SLC fills enable every byte of a
  beat, so a beat never holds FILL bytes of both kinds. ``full`` counts memory
  bytes out, so a line that memory completes under partial dirty data goes down
  in the Ptl form.
* The SN TXDAT reader writes only what memory lacks. Its byte enables leave out
  memory bytes, its word poison comes only from the sources of the enabled bytes
  (the merge mark and a SECDED error still count), and a word with no enabled byte
  carries no poison. The data of a byte left out is not specified. SLC fill
  bytes are dirty data and stay in.
* Tracker lines keep the tags and tag updates of each beat of own data, whether
  or not it enables a byte, in flops beside the rank (1,280 bits). The SN TXDAT
  reader returns the tags of the beat it reads, and they are not specified
  until an own beat has been written since the clear. The other readers return
  zero tags, so data to an RN carries none. ``jun_sn`` sends the tags only when
  the request's TagOp is not Invalid, and the tag updates only with TagOp
  Update.
* The memory bytes, tags and word mask of the SN TXDAT reader are looked up
  with the request and registered beside the source poison, so nothing is added
  to the bank read stage.
* Source poison is kept per byte beside the byte's rank, and a word reads as
  poisoned when one of its present bytes came poisoned. A poison bit per word
  would make the result depend on arrival order, as the example under Poison in
  the specification shows, so the 5,120 byte bits stay.
* A line can be marked to read as poisoned in every word until it is cleared.
  The wflow marks it through two ports, for a read whose SN wait was aborted and
  for a merge into a poisoned SLC copy, so that the merged line goes back into
  the copy poisoned in every word. The two marks are kept apart, because the SN
  TXDAT reader sees only the merge mark. The aborted read stands for memory
  bytes that never came, and that reader leaves memory bytes out.

Each bank has one RAM read and one RAM write a cycle, and its write queue
issues its head every cycle it holds one. The queue head and the readers
share the read port:

* A head that keeps bytes takes the read port, and no reader is admitted in
  that cycle.
* A head that keeps nothing uses only the write port, two cycles later, so a
  reader can be admitted in the same cycle.
* A reader is admitted only while no write to its line waits in the bank's
  push registers or queue. The reader that follows such a write therefore
  issues at least one cycle after it, and the row it reads is taken from the
  write bypass of the RAM.
* A reader also waits while a write that reads its row waits in the bank. The
  row reads of a bank, and so its SECDED reports, then keep the order in which
  the accesses were taken. A reader passes only writes that read nothing.

At most one access a cycle reads the row, so each bank still sends at most one
SECDED report a cycle. ``jun_dbuf`` builds the SLC reader as a line reader
when ``SLC_LINE_READ`` is set and the TXDAT reader when ``TXDAT_LINE_READ`` is
set, and ``jun_hn`` sets both. With a parameter clear that reader reads one
beat a request. The dbuf unit testbench is run with the SLC reader both ways
(unit tests ``dbuf`` and ``dbuf_line``) and always with single-beat TXDAT
reads, so the TXDAT line reader runs only at the top level.

``jun_tx`` picks one CompData entry at a time and reads its whole line. The
next entry is picked in the cycle the read is taken, and the returned lines wait
in a four-line FIFO. The FIFO head sends beat 0 and then beat 1 to the TXDAT
link. A read is issued only when its line will find room in the FIFO, counting
the reads in flight.

``jun_slc_data`` keeps one four-deep request FIFO per bank and serves it in
order, so a read queued behind a write to the same line sees that write.

* A write at the head fetches its line from dbuf. The fetcher picks one bank a
  cycle, round robin over the banks whose head is a write that has not been
  fetched, and holds the pick until dbuf takes it. Fetches of different banks
  overlap, so up to three are in flight (one offered, two waiting for data).
* Both beats arrive together two cycles after the request is taken, are
  encoded and held in the bank's line register. The bank writes in the next
  cycle it is free.
* A read issues when the bank is idle and one of its two return registers
  (``jun_slc_data_return``) is free. Lines go out of the return registers in
  issue order. The words are checked, corrected and sent to the fill port as
  beat 0 then beat 1, and the register is free after beat 1.
* A bank takes one access every other cycle.

The owner of a line keeps it until the SLC write of that line completes
(``done_valid``), so a line is never cleared or reallocated while its fetch is
queued or in flight.

SLC data request port
---------------------

The request port of ``jun_slc_data`` is shared by the eviction reads of
``jun_slc_tag`` and the flow requests of ``jun_wflow``. Eviction reads win the mux
in ``jun_hn``, because the eviction queue must drain for replayed passes to get in,
and a request that is not taken keeps the port.

On the flow side ``jun_wflow_down`` has 72 requesters, the 64 tracker entries
followed by the 8 SF victim-buffer lines, and picks in two stages:

* Each data bank keeps a round-robin order over the requesters whose SLC set
  falls in it. The bank's pointer moves only on grants into that bank.
* A round robin over the four banks picks one of those that have a requester and
  show room (``bank_room``).

The grant goes to the first requester of the picked bank. A grant that is not
taken in its cycle is held, its grant vector and request fields in registers
that bypass the arbiters, and it then goes on without room, because an eviction
read can fill its bank after the grant. The pointers move when a grant is made,
not when it is taken. No other grant can pass a held one, so the order is the
same, and the ready of ``jun_slc_data`` reaches neither the pointers nor the
arbiters' requests.

The room flag keeps one full bank queue from holding the port for the other three.
A requester whose bank is full is not dropped from its bank's order, so it keeps
its place, and the next free slot of the bank goes to the first requester in that
order. Its wait is therefore bounded in grants:

* While a requester waits, each other requester enters its bank at most once, so
  at most 71 flow grants (requesters less one) go into its bank ahead of it.
* A bank that has a requester and shows room is passed over by at most three
  grants into other banks (banks less one).

The bound is given in grants, not cycles, because the time a bank takes to free
a slot depends on its own service (write line fetches and return registers), not
on the port. Eviction reads come on top and are not counted. ``jun_wflow_down``
asserts the first bound for every requester, and the fairness assertion of
``jun_rr_arb`` checks the second in the bank round robin. The formal job
``slc_port_wait`` proves both for the port as built. In every top-level test
the testbench checker ``jun_tb_slc_wait`` fails the run when one requester enters
a bank twice during another's wait for it.

A single round robin over all 72 requesters, with the room flag masking every
requester whose bank is full, does not bound the wait. Its pointer passes over a
blocked requester whenever grants go elsewhere, and a free slot goes to whichever
requester of the bank comes first after the pointer at that moment. In the
two-stage pick the room flag feeds only the four-bank round robin, after the
per-bank picks, so it drives less logic than a mask on all 72 requests. The
two-stage pick costs ``jun_wflow`` 241 registers more than a single round
robin (four pointers, the bank pointer and the held request fields, against one
pointer).

The table compares the two picks in the same tests.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Run
     - One round robin, room mask
     - Per-bank orders, as built
   * - ``bandwidth``, beats a cycle
     - 0.979 (seed 1)
     - 0.979, 0.978 and 0.981 (seeds 1 to 3)
   * - ``bandwidth``, ReadUnique data after the request, average and worst
     - 48.9 and 380 cycles (seed 1)
     - 46.8 and 114, 47.5 and 146, 49.1 and 140 cycles
   * - ``bandwidth``, longest wait at the port and most grants into the bank
       ahead of one requester
     - 340 cycles and 84 grants, 206 checker errors (seed 1)
     - 88 to 102 cycles and 20 to 24 grants, no error
   * - ``slc_bank_wait``, the same
     - 627 cycles and 208 grants, 646 checker errors (seed 1)
     - 164 to 168 cycles and 58 to 60 grants (seeds 1 to 3), no error

Write-back bandwidth
--------------------

The target is 0.9 RXDAT beats a cycle of full-line WriteBackFull that hits the SLC,
from 8 RNs, with a 40-cycle memory. We budget it for the mix of the bandwidth run,
in which each RN behaves like an L2 that writes back a dirty line and takes back
another with ReadUnique. ReadUnique hits the SLC and leaves the copy as it is, so
the next WriteBackFull of that line hits again. At the target the slice moves 0.45
lines a cycle in each direction, and every line costs:

* two passes, one for each request, each a hit on a dirty SLC copy that needs no
  second pass;
* a WriteBackFull request flit, two RXDAT beats, CompDBIDResp on TXRSP, two dbuf
  beat writes, one line fetch out of dbuf and one SLC data bank write;
* a ReadUnique request flit, one SLC data bank read, two fill beats into dbuf, one
  TXDAT line read out of dbuf, two TXDAT beats of CompData and a CompAck on
  RXRSP.

Nothing is read from or written to memory, and no snoop is sent, because each RN
takes back only lines that it wrote back itself.

Budget
~~~~~~

The table gives each resource's capacity, its load at the target with lines spread
evenly over the banks, and what the bandwidth run measured on seed 1, first with the
RTL before the changes described below (0.717 beats a cycle) and then as built
(0.979). Measured rates are per cycle over the 20,000-cycle window. The SF and tag
figures are the passes spread over their banks.

.. list-table::
   :header-rows: 1
   :widths: 20 11 13 20 18 18

   * - Resource
     - Capacity a cycle
     - Load at 0.9
     - Measured at 0.717, before
     - Measured at 0.979, as built
     - Queue, as built
   * - RXREQ link
     - 1 flit
     - 0.9
     - 0.865, of which 0.149 are requests that got RetryAck
     - 0.990, 213 RetryAcks
     - 8-flit receive buffer
   * - RXDAT link
     - 1 beat
     - 0.9
     - 0.717
     - 0.979
     - 8-flit receive buffer
   * - RXRSP link (CompAck)
     - 1 flit
     - 0.45
     - 0.356
     - 0.488
     - 8-flit receive buffer
   * - TXRSP link
     - 1 flit
     - 0.45
     - 0.656 with RetryAck and PCrdGrant
     - 0.511
     - none, entries wait at the arbiter
   * - TXDAT link and reader
     - 1 beat
     - 0.9
     - 0.712
     - 0.976
     - 4-line FIFO
   * - Pick stage
     - 1 pass
     - 0.9
     - 0.716, 766 cycles held by hazards
     - 0.979, 304 cycles held by hazards
     - ready entries in the tracker
   * - SF bank (16), read and write
     - 1 access
     - 0.056 each
     - 0.045
     - 0.061
     - none
   * - SLC tag bank (8 in each copy)
     - 1 access
     - 0.11 reads and 0.11 writes
     - 0.09 each
     - 0.122 each
     - held write slot
   * - SLC data request port
     - 1 request
     - 0.9
     - 0.716, held 5,675 cycles by a full bank queue
     - 0.979, never held by a full bank queue
     - one held grant, new grants only to banks with room
   * - SLC data bank (4)
     - RAM 0.5 access, 0.33 with this mix (below)
     - 0.1125 reads and 0.1125 writes
     - 0.11 reads and 0.107 writes
     - 0.124 reads and 0.124 writes
     - 4 requests, one line register, two return registers
   * - Fill port into dbuf
     - 1 beat
     - 0.9
     - 0.71
     - 0.99
     - the banks' return registers
   * - dbuf line fetch for SLC writes
     - 1 line
     - 0.45
     - 0.36, refused 2,374 cycles
     - 0.495, refused 1,685 cycles
     - one held pick, two in flight
   * - dbuf bank write port (4)
     - 1 beat
     - 0.45 (0.225 RXDAT, 0.225 fill)
     - 0.36
     - 0.49
     - 8 entries, link ready drops above 4
   * - dbuf bank read port (4)
     - 1 beat
     - 0.45 (0.225 TXDAT, 0.225 fetch)
     - 0.36
     - 0.49
     - none, readers wait at their bank pair
   * - Tracker
     - 64 entries
     - 0.9 allocations, at most 71 cycles each
     - 54.9 entries valid on average
     - 59.6 entries valid on average, never full
     - RetryAck when full
   * - Release arbiter
     - 1 entry
     - 0.9
     - 0.716
     - 0.979
     - waiting entries stay valid

Fill beats and WriteBackFull beats go to lines that were cleared at allocation, so
they keep no byte and take no read slot in their dbuf bank. The SF and tag loads are
small, and the hazard filter held the pick in under 4% of the cycles.

SLC data bank
~~~~~~~~~~~~~

A bank's RAM takes one access every other cycle, but the bank serves its queue
more slowly than that:

* A read that issues in cycle *t* returns its line to one of the bank's two return
  registers at *t* + 3. Beat 0 goes to the fill port at *t* + 3 and beat 1 at
  *t* + 4 at the earliest. A second read can issue at *t* + 2 into the other
  register, and a third once the first register is free after its beat 1. A read
  waits longer when the fill port serves another bank.
* A write fetches its line only when it reaches the head of the queue. The fetch is
  taken in that cycle *h* at the earliest, both beats arrive at *h* + 2, the line
  register is loaded at *h* + 3 and the write issues then. The next head is seen at
  *h* + 4.

The spacing of two accesses in one bank is therefore:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - First access, then second
     - Cycles between issues
     - With one return register
     - RAM alone
   * - read, then read
     - 2
     - 5
     - 2
   * - read, then write
     - 4
     - 4
     - 2
   * - write, then write
     - 4
     - 4
     - 2
   * - write, then read
     - 2
     - 2
     - 2

With reads and writes evenly mixed in random order this averages 3 cycles an
access, 0.33 accesses a cycle, against a load of 0.225 at the target (3.75 cycles
and 0.27 with one return register). In the run as built the busiest bank served
0.248 accesses a cycle. A bank head waited for its line in 30% of the bank cycles
and for a return register in 15%, so the write fetch at the head is the larger
wait.

The bank queues take requests from one shared request port, loaded to 0.9 at the
target. ``jun_wflow_down`` offers a new grant only to a requester whose bank has
room, so a full bank queue never holds the port for the other three banks. The
room flag (``bank_room``) is the queue's ready, its count register against the
depth. That register already holds the previous cycle's push and pop, so a bank that
takes its fourth request shows no room in the next cycle and is never granted
twice for one slot. A granted request waits only when an eviction read, which goes
ahead of the flows at the port, has filled the bank after the grant.

dbuf and TXDAT
~~~~~~~~~~~~~~

A TXDAT reader that reads one beat a request runs at one beat a cycle at most,
exactly the rate of the TXDAT link, so a cycle in which dbuf refuses it is a cycle
lost on the link. At the target the SLC line fetch takes 0.45 line reads a
cycle, each holding two of the four banks, so it meets the TXDAT reader's bank in
about 0.225 to 0.25 of the cycles and wins half of those meetings. That caps TXDAT
at about 0.875 to 0.89 beats a cycle, under the target whatever the SLC side does.
Giving TXDAT priority only moves the loss to the line fetch and so to the SLC
writes.

``jun_tx`` therefore reads whole lines into a four-line FIFO. It needs 0.45 line
reads a cycle, each from one bank pair, and a refused read costs no link cycle while
the FIFO holds a line. With two line readers, dbuf arbitrates each bank pair as one, as
described under Data path.

Accesses that meet
~~~~~~~~~~~~~~~~~~

The mix brings these accesses together in one cycle or on one line:

* A fill beat of a ReadUnique and the line fetch of a WriteBackFull in one dbuf bank
  use the bank's write and read ports, so both go in that cycle. The fill beat also
  meets RXDAT beats in the bank's write queue, which takes up to three pushes a
  cycle and writes one. A reader is held only by a write to its own line, and the
  two entries own different lines.
* The TXDAT line read and the SLC line fetch of one bank pair meet at the pair's
  arbiter, which grants one of them both banks. The other waits a cycle.
* An SLC data bank never reads and writes in one cycle. Its queue issues in order,
  one access every other cycle at most, so a read queued behind a write of the same
  line returns that write's data. Two reads in the return registers leave in issue
  order.
* A WriteBackFull of a line whose ReadUnique entry is still sending CompData waits
  in the tracker behind that entry, its line predecessor, which leaves only after
  both CompData beats have gone out and CompAck has come. The SLC copy is therefore
  read before it is overwritten. A CompData line waiting in the TXDAT FIFO changes
  nothing, because the RN sends CompAck only after both beats. The run rarely meets
  this case, because an RN writes a line back about 32 of its own write-backs after
  taking it, and it measured 0.00 transactions on average waiting on an older one of
  their line.

Tracker
~~~~~~~

An entry is released after its SLC access has completed and, for ReadUnique, after
CompAck. Each RN of the run has 16 workers but a limit of 8 requests in flight
(``+outstanding``), so the 8 RNs keep 64 requests in flight, as many as the tracker
has entries, and an entry lives longer than its transaction is open at the RN. At
0.9 allocations a cycle the entries must leave within 71 cycles on average. Before
the changes the SLC request port and bank waits made ReadUnique return data 83.5
cycles after its request on average, the tracker held 54.9 entries, and a class with
retries pending retries new requests too, so 10 to 14 cycles of a full tracker cost
about 3,000 retries in the window. As built, ReadUnique data came 48.9 cycles after
the request on average, the tracker was never full, and 213 requests were retried.

Measured figures
~~~~~~~~~~~~~~~~

``make bandwidth`` (seed 1) and the same run on seeds 2 and 3:

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 24 12 26

   * - Seed
     - Before
     - As built
     - WriteBackFull SLC hits, misses, as built
     - Retries, as built
     - Request port held, fetch refused (cycles), as built
   * - 1
     - 0.717
     - 0.979
     - 9,813, 0
     - 213
     - 0, 1,685
   * - 2
     - 0.709
     - 0.982
     - 9,839, 0
     - 180
     - 0, 1,675
   * - 3
     - 0.713
     - 0.977
     - 9,793, 0
     - 230
     - 0, 1,649

Every WriteBackFull in the window hit the SLC on every seed, before and as built.
Before the changes the limit was the SLC data path. The bank service time and the
request port held by a full bank queue delayed every SLC access, entries stayed in
the tracker until it was nearly full, and the retries that followed throttled the
RNs. As built, the run reports the tracker as its limit, with the RXREQ link at 0.99.

Before building the changes we ran the test on copies of the RTL, each changed as
the table says:

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Copy
     - Seed 1
     - What limits it
   * - 16-entry SLC data bank queues, with or without the early read issue below
     - 0.847
     - TXDAT reader refused by dbuf in 15% of the cycles, CompData waits 56 cycles
       for the TXDAT pick
   * - 16-entry queues, the early read issue and TXDAT given priority at the dbuf
       banks
     - 0.764
     - SLC line fetch refused in 7,152 cycles
   * - 16-entry queues, TXDAT reading whole lines into a FIFO of four lines
     - 0.905
     - SLC data bank queues hold requests in 98% of the cycles
   * - As above, with a read issuing in the cycle its bank's return register frees
     - 0.948
     - SLC data banks, 530 retries
   * - 4-entry queues, TXDAT whole lines and the early read issue
     - 0.784
     - request port held 4,326 cycles

The 16-entry queues with whole-line TXDAT reads reached 0.905 without the early read
issue, so of the copies' three changes only the whole-line reads were needed with
deep queues. The early read issue added margin, at the cost of a path from the fill
port's ready to the RAM enable.

Changes built
~~~~~~~~~~~~~

The budget arithmetic and a cycle model give this: the whole-line TXDAT reads are
needed, and on the SLC side any one change alone falls short, while the room flag
with either a second return register or a write-line prefetch reaches the target,
and so do the last two together. We built three changes, in this order, and
measured on seed 1 after each:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Change
     - Seed 1
   * - TXDAT reads whole lines into a four-line FIFO, and dbuf arbitrates each bank
       pair as one
     - 0.728
   * - Each SLC data bank returns reads into two line registers
     - 0.851
   * - The SLC request arbiter grants only requesters whose bank has room
     - 0.979

A write-line prefetch into a second line register per bank, so that a write at the
head finds its line loaded, was not built. It would remove the largest remaining
bank wait, the head write waiting for its fetch.

In the run as built the fill port runs at 0.99 beats a cycle, with only the banks'
return registers in front of it. It can be made to write a whole line into its two
dbuf banks in one cycle, as the line fetch reads them, if it becomes the limit.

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
     - Line fetch offered. The beat 1 write issues from its bank queue.
   * - d8
     - slc_data, dbuf
     - Both beats read from dbuf, data back in d10.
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

Register storage
================

The default build holds about 110,000 registers after synthesis (the README gives
them per unit). The RAM wrappers place every array over 4,096 bits in SRAM macros,
so what remains in registers is state that many readers see at once, state that
every entry updates in the same cycle, pipeline stages, and buffers under the
macro threshold. The largest holders are listed below with the reason each is a
register. Counts are register bits from the flat synthesis netlist.

.. list-table::
   :header-rows: 1
   :widths: 14 30 10 46

   * - Unit
     - Holder
     - Bits
     - Why registers
   * - ``jun_dbuf``
     - bank write queues (``queue_q``), 4 banks of 8 entries
     - 10,464
     - Each bank's queue is 2,616 bits, under the macro threshold, and is read one
       entry at a time.
   * - ``jun_dbuf``
     - beat ranks (``rank_q``) and byte poison (``byte_poison_q``) of 80 lines
     - 15,360
     - The full and poisoned flags of every line are formed in parallel, and two
       write ports and the readers index them in the same cycle.
   * - ``jun_wflow``
     - flow state of the 64 entries (``state_q``)
     - 9,023
     - Every entry's sequencer advances in the same cycle.
   * - ``jun_pocq``
     - request info (``info_q``) and entry state (``entry_q``) of the 64 tracker
       entries
     - 9,472
     - The address hazard CAM compares every entry, and six units read the request
       info by entry in the same cycle.
   * - ``jun_slc_data``
     - read, store and return codewords of the four banks
     - 7,008
     - Pipeline stages of 584-bit SECDED codewords.
   * - ``jun_ras``
     - RN and SN wait timers, error report queues
     - 6,432
     - Every timer counts in every cycle. The queues are read one entry at a time.
   * - ``jun_ras``
     - line and requester of each wait owner (``ended_line_q``,
       ``ended_source_q``, ``ended_victim_line_q``)
     - 3,760
     - The waits of many owners end on the same tick boundary, and each owner's copy
       is taken in that cycle.
   * - ``jun_snp``
     - RXDAT receive buffer, snoop response rows
     - 6,960
     - The rows of all snoop ids are updated in parallel. The buffer is read one
       flit at a time.
   * - ``jun_sn``
     - slot info of 32 slots, RXDAT receive buffer, TXDAT output queue
     - 7,304
     - The slots run in parallel. The two buffers are read one flit at a time.

Storage read one entry at a time stays in registers in these places: the link
receive buffers (``jun_link_rx`` in ``jun_snp`` and ``jun_sn``, 8 flits of 346 to
348 bits, and in ``jun_rxreq``), the dbuf bank write queues, the RAS report
queues, the SN TXDAT output queue and the TXDAT line FIFO of ``jun_tx`` (2,520 bits).
Each holds under 4,096 bits, so the wrapper keeps it in flops by its rule. A
1R1W register-file macro would have to be tiled several times over the flit width
and would give read data one cycle after the address, which adds a cycle to every
link buffer that reads in the cycle after a push. We have not moved any of them.

Differences from the specification
==================================

We know of no departure of the built units or the top from the specification, and
Known issues in the README lists none. A weakness that the specification allows is
not a departure and is listed in the README only. A departure found later is listed
both here and under Known issues in the README, with the top-level test that fails
on it.
