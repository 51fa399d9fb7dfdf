Coherence model
===============

Home is the point of coherence and of serialization for the lines in its share of
the address space. We specify each transaction as one decision followed by the
messages that carry it out. The decision is taken at the transaction's pass through
the request pipeline. Home reads the SF and SLC state of the line and the mode and
allocation registers, then chooses the snoops, the data source, the responses, the
downstream requests and the new SF and SLC state, and writes that state at once.
Passes on one line are taken in acceptance order and never overlap (see Ordering),
so a reference model can apply each pass as one atomic step and then expect its
messages in the order given here.

Two short follow-up passes exist. The undo pass invalidates an SLC way whose data
did not come, and the place pass puts data that the first pass could not plan for.
Both change only the SLC.

Messages are named as in the AMBA 5 CHI Architecture Specification. A message name
followed by a state, as in SnpRespData_I_PD or CompData_UC, means that message with
that Resp value. RespErr values are OK, EXOKAY, DERR and NDERR. SnNotice
(``SN_NOTICE``) is a response of ours from the SN to Home. The SN sends it for each
DBIDResp, CompData or Persist that it sends straight to a requester, and its kind
names which one.

Request node states
-------------------

No RN ever holds a line in SD, because the snoops Home sends have DoNotGoToSD set and
Home never passes dirty data to a requester that will share the line.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - State
     - Meaning
     - Reached by
   * - I
     - No copy.
     - Reset, a snoop, an eviction, a CopyBack.
   * - SC
     - Shared clean.
     - CompData_SC, or a snoop that leaves SC.
   * - UC
     - Unique clean.
     - CompData_UC, Comp_UC from a held copy, WriteCleanFull.
   * - UCE
     - Unique with no data.
     - Comp_UC for a CleanUnique whose copy a snoop took before its pass.
   * - UD
     - Unique dirty, whole line valid.
     - A store in UC, CompData_UD_PD, or the full-line write that must follow
       MakeUnique.
   * - UDP
     - Unique dirty, only some bytes valid.
     - A partial store in UCE.

An RN may drop a line silently from SC, UC or UCE. Dirty data leaves an RN only in a
snoop response or a CopyBack. The requests an RN may send from each state are:

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Request
     - Sent from
     - State afterwards
   * - ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared
     - I
     - I, SC or UC as granted
   * - ReadUnique, ReadPreferUnique
     - I, SC
     - UC or UD as granted
   * - MakeReadUnique, CleanUnique
     - SC (or I after a snoop took the copy)
     - UC, UCE or UD as granted
   * - MakeUnique
     - I, SC
     - UD after the full-line store
   * - Evict
     - SC, UC, UCE
     - I
   * - CleanShared, CleanSharedPersist, CleanSharedPersistSep
     - I, SC, UC, UCE
     - unchanged
   * - CleanInvalid, CleanInvalidPoPA, MakeInvalid
     - I
     - I
   * - WriteUnique forms, WriteUniqueZero
     - I
     - I
   * - WriteBackFull, and WriteBackFull with a CMO
     - UD, UC, SC
     - I
   * - WriteBackPtl
     - UDP
     - I
   * - WriteCleanFull, and WriteCleanFull with a CMO
     - UD, UC
     - UC
   * - WriteEvictFull
     - UC
     - I
   * - WriteEvictOrEvict
     - UC, SC
     - I

ReadNoSnp and the WriteNoSnp forms are for non-snoopable memory and do not involve RN
states. CAH may be set only on a CopyBack from a clean copy (UC or SC).

Snoop filter
------------

The SF holds, for each line that an RN may hold, a presence vector with one bit per
RN and an owner field. An owner is named when one RN holds the line in UC, UCE, UD or
UDP, and then its bit is the only one set. The SF is precise in that it tracks each
RN separately, and it is conservative. A bit stays set after a silent eviction, and
an owner stays named after a SnpOnce or SnpCleanShared that left it in SC or I.

The scoreboard checks these invariants after each pass and at each message:

- An RN that holds a line in a valid state has its presence bit set.
- An RN in UC, UCE, UD or UDP is the named owner, so there is at most one.
- While an owner is named, no other presence bit is set.

The pass classifies the SF state of the requested line as one of the following. The
flow tables use these names.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Name
     - SF state at the pass
   * - Empty
     - No presence bit is set (SF miss in a precise set).
   * - Self
     - Only the requester is present, as sharer or owner.
   * - Shared
     - Some RN other than the requester is present, and no owner is named.
   * - Owned
     - An RN other than the requester is the named owner.
   * - Imprecise
     - SF miss in a set that has lost a way to an uncorrectable error.

When a pass removes the owner, the owner field is cleared, and the SF way is freed
once no presence bit remains. When a pass adds an RN to a line that the SF does not
hold, it allocates an SF way. If the set is full, a way chosen by pseudo-LRU (never
one held by a live transaction) moves to the SF victim buffer and is
back-invalidated (see SLC allocation). The pass replays if the victim buffer is
full. A transaction holds the SF way and the SLC way of its line from its pass
until its release, except the clean copy under data left to a place pass (SLC
allocation). A request that has been accepted but has not passed holds
neither, so its line can become an SF victim while it waits, and it then passes
after the back-invalidation.

System level cache
------------------

The SLC is non-inclusive and holds each line in one of four states.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - invalid
     - No copy.
   * - clean
     - Equal to memory.
   * - dirty
     - Newer than memory. Home must write it downstream before dropping it.
   * - poisoned
     - Dirty data that could not be written downstream. All its words read as
       poisoned. It is never chosen as a victim, and leaves only when a full line
       of newer data (written, or dirty snoop data) replaces it or MakeUnique or
       MakeInvalid discards it.

While the SF names no owner, the current data of a line is the SLC copy if it is
valid and memory otherwise. While an owner is named, the SLC copy may be stale, and
the owner's data takes precedence whenever the owner returns any.

Snoops
------

Home sends one snoop flit per transaction, and the mesh delivers it to each target
in its mask.
It never sends a forwarding snoop, so snoop data always comes to Home. DoNotGoToSD is
always set. RetToSrc is set only on a snoop to a named owner for a request
that needs data, and then the owner returns any valid copy it holds. Snoops
sent to all RNs because the set is imprecise have RetToSrc clear, so only a
dirty copy comes back.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Snoop
     - Sent for
     - Target ends in
   * - SnpOnce
     - ReadOnce with an owner
     - UC, SC or I
   * - SnpClean
     - ReadClean with an owner
     - SC or I
   * - SnpNotSharedDirty
     - ReadNotSharedDirty with an owner
     - SC or I
   * - SnpShared
     - ReadShared with an owner
     - SC or I
   * - SnpUnique
     - ReadUnique, ReadPreferUnique, MakeReadUnique without a held copy, the
       WriteUnique forms
     - I
   * - SnpCleanShared
     - CleanShared, CleanSharedPersist, CleanSharedPersistSep and the CopyBack CMO
       forms that clean, each with an owner other than the requester
     - UC, SC or I
   * - SnpCleanInvalid
     - CleanUnique, MakeReadUnique with a held copy, CleanInvalid, CleanInvalidPoPA,
       WriteBackFullCleanInv, WriteBackFullCleanInvPoPA, SF back-invalidation, and
       misses in an imprecise set
     - I
   * - SnpMakeInvalid
     - MakeUnique, MakeInvalid, WriteUniqueZero
     - I, dirty data discarded

The targets are the RNs present in the SF other than the requester, or only the
owner where the tables say so. A miss in an imprecise set snoops all RNs other than
the requester with SnpCleanInvalid, also in flows that would otherwise send no snoop.
Flows that use SnpMakeInvalid keep it. Plain CopyBacks, Evict and non-snoopable
requests send no snoop, even there.

Snoop responses
---------------

An RN answers a snoop from the state it holds when the snoop arrives, whatever
requests it has outstanding. A snooped RN that passes dirty data ends in SC or I. The
accepted responses are:

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 18 16 12

   * - RN state
     - SnpClean, SnpNotSharedDirty, SnpShared
     - SnpOnce
     - SnpUnique, SnpCleanInvalid
     - SnpCleanShared
     - SnpMakeInvalid
   * - I or UCE
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
     - SnpResp_I
   * - SC
     - SnpResp_SC, SnpResp_I, or with RetToSrc SnpRespData_SC, SnpRespData_I
     - SnpResp_SC, SnpResp_I, or with RetToSrc SnpRespData_SC, SnpRespData_I
     - SnpResp_I, or with RetToSrc SnpRespData_I
     - SnpResp_SC, SnpResp_I
     - SnpResp_I
   * - UC
     - SnpResp_SC, SnpResp_I, or with RetToSrc SnpRespData_SC, SnpRespData_I
     - SnpResp_UC, SnpResp_SC, SnpResp_I, or with RetToSrc SnpRespData_UC,
       SnpRespData_SC, SnpRespData_I
     - SnpResp_I, or with RetToSrc SnpRespData_I
     - SnpResp_UC, SnpResp_SC, SnpResp_I
     - SnpResp_I
   * - UD
     - SnpRespData_SC_PD, SnpRespData_I_PD
     - SnpRespData_SC_PD, SnpRespData_I_PD
     - SnpRespData_I_PD
     - SnpRespData_SC_PD, SnpRespData_I_PD
     - SnpResp_I
   * - UDP
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD
     - SnpRespDataPtl_I_PD
     - SnpResp_I

RetToSrc can reach an RN in SC, because a named owner may have been downgraded by an
earlier SnpOnce or SnpCleanShared. With RetToSrc set, a target in SC or UC must
return data. Home handles the three kinds of response as follows:

- SnpResp carries no data. It only counts towards the responses the snoop awaits.
- SnpRespData without PD carries clean data. Home uses it as the read data source
  and otherwise drops it.
- SnpRespData with PD, and SnpRespDataPtl, carry dirty data that Home must keep. It
  is merged into the transaction's line below the requester's write bytes and
  above SLC or memory data. The flow then either passes it to the requester
  (CompData_UD_PD), overwrites it entirely with the requester's write, or keeps it
  as SLC allocation describes.

A response whose Resp the snoop does not allow is logged as a protocol error. It still
counts as that RN's response, and data with PD set is kept.

A legal snoop returns at most one data message, from the RN that holds the line
dirty or was sent RetToSrc. When more than one arrives, Home keeps the first, unless
it is clean and a later one carries dirty data, which then replaces it. A clean
message that is replaced while its second beat is still to come drops that beat
without a record. Every other later data message, a second one from the same RN
included, is dropped and logged. Each still counts as its RN's response, so the
snoop completes. When two RNs both return dirty data, the second is lost, because the
SF can name only one owner.

Read and dataless flows
=======================

The read, dataless and exclusive flows are ours, written from common knowledge of CHI.
They follow these rules:

- The data source is the owner's snoop data, then the SLC copy, then memory. Partial
  snoop data is merged over the SLC or memory line.
- Home sends CompData or Comp only after every snoop response of the pass has
  arrived, also when the data comes from the SLC.
- Home reads memory or the SLC only after the last snoop response has arrived. A memory
  read uses direct memory transfer (DMT) when the granted state is I or UC, no SLC
  fill is planned, no partial snoop data has to be merged and the CompData does
  not carry EXOKAY. Otherwise the data comes through Home. An exclusive load, and
  an exclusive MakeReadUnique that passes, need Home's own CompData, because the
  SN cannot give it EXOKAY. A failing exclusive store served as a read may use DMT.
- With DMT, Home sends ReadNoSnp to the SN with ReturnNID and ReturnTxnID set to the
  requester's, and the SN sends CompData_UC straight to the requester. The requester
  of ReadNoSnp or ReadOnce keeps no copy, whatever the Resp.
- CompData from Home for ReadNoSnp or ReadOnce carries Resp I.
- ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique, ReadPreferUnique,
  MakeReadUnique, CleanUnique and MakeUnique need ExpCompAck set. For these, and for
  any request with ExpCompAck set, the requester sends CompAck after its CompData or
  Comp, and Home releases the line only after CompAck.
- A ReadNoSnp or ReadOnce with Order other than none gets ReadReceipt as soon as it
  is allocated in the tracker. The requester must accept ReadReceipt and CompData in
  either order.
- An opcode outside the set in this document completes with one Comp carrying
  NDERR, takes no tracker entry, and is logged.

Reads
-----

Every read looks up the SLC at its pass. A hit on a clean or dirty copy
supplies the data from Home and leaves the SLC state unchanged. A hit on a poisoned
copy, when no snoop data replaces it, returns CompData with all words poisoned and
the RespErr mapped for poison. In the SLC column, a fill under read_fill can happen only on a miss, and
placed means put by a place pass. Both follow SLC allocation.

.. list-table::
   :header-rows: 1
   :widths: 14 9 18 14 16 14 15

   * - Request
     - SF
     - Snoop
     - Data source
     - Requester gets
     - New SF
     - SLC
   * - ReadNoSnp
     - not read
     - none
     - SLC, memory
     - CompData
     - unchanged
     - fill under read_fill
   * - ReadOnce
     - Empty, Self, Shared
     - none
     - SLC, memory
     - CompData
     - unchanged
     - fill under read_fill
   * - ReadOnce
     - Owned
     - SnpOnce to the owner, RetToSrc
     - snoop, SLC, memory
     - CompData
     - unchanged
     - dirty snoop data placed
   * - ReadOnce
     - Imprecise
     - SnpCleanInvalid to all others
     - snoop, SLC, memory
     - CompData
     - unchanged
     - dirty snoop data placed
   * - ReadClean, ReadNotSharedDirty, ReadShared
     - Empty, Self, Imprecise
     - none (Imprecise: SnpCleanInvalid to all others)
     - snoop, SLC, memory
     - CompData_UC
     - requester is owner
     - fill under read_fill (Imprecise: dirty snoop data placed)
   * - ReadClean, ReadNotSharedDirty, ReadShared
     - Shared
     - none
     - SLC, memory through Home
     - CompData_SC
     - requester added
     - fill under read_fill
   * - ReadClean, ReadNotSharedDirty, ReadShared
     - Owned
     - SnpClean, SnpNotSharedDirty or SnpShared to the owner, RetToSrc
     - snoop, SLC, memory through Home
     - CompData_SC
     - owner and requester present, no owner named
     - dirty snoop data placed
   * - ReadUnique, ReadPreferUnique
     - Empty, Self
     - none
     - SLC, memory
     - CompData_UC
     - requester is owner
     - fill under read_fill
   * - ReadUnique, ReadPreferUnique
     - Shared
     - SnpUnique to the other sharers
     - SLC, memory
     - CompData_UC
     - requester is owner
     - fill under read_fill
   * - ReadUnique, ReadPreferUnique
     - Owned, Imprecise
     - SnpUnique to the owner with RetToSrc (Imprecise: SnpCleanInvalid to all
       others)
     - snoop, SLC, memory
     - CompData_UD_PD if any snoop data had PD, else CompData_UC
     - requester is owner
     - unchanged
   * - MakeReadUnique
     - requester present
     - SnpCleanInvalid to the other present RNs
     - none
     - Comp_UC
     - requester is owner
     - unchanged
   * - MakeReadUnique
     - requester absent
     - as ReadUnique
     - as ReadUnique
     - as ReadUnique
     - requester is owner
     - as ReadUnique

We serve ReadPreferUnique as ReadUnique. When ReadUnique, ReadPreferUnique or
MakeReadUnique passes dirty snoop data to the requester as CompData_UD_PD, Home keeps
no copy of it and leaves the SLC as it was. In all other reads, dirty snoop data is
kept at Home. A dirty SLC copy stays dirty when a read is served from it, including a
read that grants UC.

Dataless requests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 24 12 16 16

   * - Request
     - SF
     - Snoop
     - Response
     - New SF
     - SLC
   * - CleanUnique
     - Empty, Self
     - none
     - Comp_UC
     - requester is owner
     - unchanged
   * - CleanUnique
     - Shared, Owned, Imprecise
     - SnpCleanInvalid to the other present RNs (Imprecise: all others)
     - Comp_UC
     - requester is owner
     - dirty snoop data placed
   * - MakeUnique
     - any
     - SnpMakeInvalid to the other present RNs (Imprecise: all others)
     - Comp_UC
     - requester is owner
     - invalidated
   * - Evict
     - any
     - none
     - Comp_I
     - requester removed
     - unchanged
   * - CleanShared, CleanSharedPersist, CleanSharedPersistSep
     - Owned
     - SnpCleanShared to the owner
     - see below
     - unchanged
     - see below
   * - CleanShared, CleanSharedPersist, CleanSharedPersistSep
     - Empty, Self, Shared, Imprecise
     - none (Imprecise: SnpCleanInvalid to all others)
     - see below
     - unchanged
     - see below
   * - CleanInvalid, CleanInvalidPoPA
     - any
     - SnpCleanInvalid to the other present RNs (Imprecise: all others)
     - see below
     - entry removed
     - see below
   * - MakeInvalid
     - any
     - SnpMakeInvalid to the other present RNs (Imprecise: all others)
     - Comp
     - entry removed
     - invalidated

MakeUnique and MakeInvalid invalidate the SLC copy in any state, because the line is
about to be overwritten or is being discarded. Nothing is written downstream for
them.

The cache maintenance requests reach either Home or memory. A CMO reaches memory
when the observer bit of the mode register is set, when it is a PoPA form, or when it
is a persist CMO, and reaches Home otherwise. The same rule applies to the CMO part of
the combined writes.

- Reaching Home, the CMO acts only on the RN caches. Dirty snoop data is kept at
  Home like any other, and the SLC copy is left as it is. Comp follows the last snoop
  response.
- Reaching memory, each dirty copy at Home (snoop data and a dirty SLC copy) is
  written downstream with WriteNoSnpFull or WriteNoSnpPtl. The SLC copy then becomes
  clean for CleanShared and the persist forms, and invalid for CleanInvalid and
  CleanInvalidPoPA. After the SN's Comp for that write (or at once if there was
  nothing to write), Home sends the CMO downstream alone. Dataless requests do not use
  the combined downstream forms.
- Reaching memory with a poisoned SLC copy, the snoop data decides, once the last
  snoop response is in. A full line of dirty snoop data ends the poisoned state, as a
  full-line write does. It is written downstream with WriteNoSnpFull, the CMO follows
  alone after the SN's Comp, and the SLC copy holds the new line, clean, or is
  invalidated for CleanInvalid and CleanInvalidPoPA. Partial dirty snoop data is
  merged into the copy, which stays poisoned in every word, and with no dirty snoop
  data the copy is left as it is. In both of these cases nothing goes downstream for
  the line, neither data nor the CMO. Comp (or CompPersist, or Persist) carries the
  RespErr mapped for poison in every case, and follows the last response it waits
  for.

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Request
     - Downstream CMO
     - Responses to the requester
   * - CleanShared, CleanInvalid (observer clear)
     - none
     - Comp after the last snoop response
   * - CleanShared, CleanInvalid (observer set), CleanInvalidPoPA
     - CleanShared, CleanInvalid or CleanInvalidPoPA
     - Comp after the SN's Comp for the CMO
   * - CleanSharedPersist
     - CleanSharedPersist
     - Comp after the SN's Comp for the CMO
   * - CleanSharedPersistSep, Persist from Home
     - CleanSharedPersist
     - Persist after the SN's Comp for the CMO, then Comp. With rsp_combined set,
       one CompPersist after the SN's Comp for the CMO.
   * - CleanSharedPersistSep, Persist from the SN
     - CleanSharedPersistSep, ReturnNID the requester
     - Comp after the SN's Comp for the CMO and its SnNotice (Persist). The SN sends
       Persist to the requester.

CleanSharedPersist is sent downstream as CleanSharedPersist whatever persist_from_sn
says, because its requester expects no Persist. A dataless CleanSharedPersistSep gets
its Comp last, so that the requester holds every message of the transaction once Comp
arrives. The rows above give only the earliest times, and Comp may always come later.

Exclusive accesses
------------------

Home holds one exclusive monitor of 32 entries. Each entry holds an agent, which is a
(SrcID, LPID) pair, and a line address. An agent has at most one entry.

- An exclusive load is any read with Excl set (ReadNoSnp, ReadClean,
  ReadNotSharedDirty, ReadShared, ReadPreferUnique). At its pass it sets the agent's
  entry to the line, replacing the agent's previous entry. If the monitor is full and
  the agent has no entry, the entry set longest ago is replaced. The monitor is thus
  always set, and the load's CompData carries EXOKAY unless an error gives DERR or
  NDERR.
- An exclusive store is CleanUnique, MakeReadUnique or a WriteNoSnp form with Excl
  set. At its pass it passes if the agent's entry holds the line, and fails
  otherwise.
- A store clears, at its pass, the entries of other agents that hold the line. The
  stores are ReadUnique, ReadPreferUnique, MakeReadUnique, CleanUnique, MakeUnique,
  all Immediate writes (with or without CMO) and both Write Zero forms. A failing
  exclusive store clears nothing.
- A passing exclusive store also clears the agent's entry, and its completion carries
  EXOKAY. A separate DBIDResp carries OK.
- A failing exclusive store sets the agent's entry to the line, so that a retried
  load and store pair can pass. Its completion carries OK.

A failing exclusive store changes no coherence state:

- CleanUnique sends no snoop, leaves the SF as it was and gets Comp_SC if the
  requester is present in the SF and Comp_I otherwise.
- MakeReadUnique with the requester present gets Comp_SC in the same way. With the
  requester absent it is served as ReadShared.
- A WriteNoSnp form still gets its DBID response and data, but the data is dropped
  and memory and the SLC are left as they were.

SLC allocation
==============

Allocation on an SLC miss is chosen per opcode group by the allocation register. A
miss allocates only when its group's bit is set, the request's MemAttr is cacheable
and allocating and not device, the data is a whole line, and the request carries no
TagOp other than Invalid.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Field
     - Data allocated on a miss
     - Allocated state
   * - read_fill
     - Memory data for ReadNoSnp, and for a read whose SF state is Empty, Self or
       Shared. The data then comes through Home.
     - clean
   * - copy_back
     - CopyBack data (full line) from the requester that the SF names as owner, for
       plain CopyBacks and CopyBacks whose CMO reaches Home.
     - dirty for UD_PD data, clean for UC or SC data
   * - write_unique
     - WriteUniqueFull, WriteUniqueFullStash, and WriteUniqueFullCleanSh when its
       CMO reaches Home.
     - dirty
   * - write_no_snp
     - WriteNoSnpFull, and WriteNoSnpFullCleanSh or WriteNoSnpFullCleanInv when the
       CMO reaches Home.
     - dirty
   * - snoop_dirty
     - Full-line dirty snoop data that Home keeps for a read or a dataless request.
     - dirty
   * - write_zero
     - WriteNoSnpZero, WriteUniqueZero.
     - dirty, all zero

The following do not allocate: partial writes (including a partial write that snoop data
completes), partial snoop data, the write-through cases of Write flows, data of a CMO
that reaches memory, SF victim data, data kept after a WriteDataCancel, and CopyBack
data from an RN that is not the named owner.

The hit and miss handling is:

- A write that hits is merged into the SLC copy, whatever the allocation register
  says, and the copy becomes dirty. Over a poisoned copy the write is placed by a
  place pass once its data and any dirty snoop data are in. A full line of them
  clears the poisoned state, and less leaves the copy poisoned. DWT writes, the write-through
  cases and writes whose CMO reaches memory are handled as Write flows describes.
- Data that Home keeps but does not allocate is written downstream if it is dirty
  and dropped if it is clean, because memory already holds clean data. Partial dirty
  data on a miss goes downstream as WriteNoSnpPtl.
- A way is chosen among the ways that no live transaction holds and that are not
  poisoned. An invalid way is taken first, and otherwise the victim is chosen by
  pseudo-LRU. The pass replays if all ways are held. It does not allocate if the
  only free ways are poisoned.
- The way is taken at the pass, before the data that fills it arrives, so a set
  can evict while one of its allocations still waits for data.
- A clean victim is dropped silently. A dirty victim moves to the 8-entry eviction
  queue and is written downstream with WriteNoSnpFull. The pass replays if the queue
  is full.
- A way allocated for data is never left valid without its whole line. If write data
  is cancelled or arrives with Resp I, or the SN's read for a fill fails, an undo
  pass invalidates the way. A way that hit keeps its old data.

Dirty data that the first pass could not plan for is put by a place pass. This covers
dirty snoop data of a read or dataless request, dirty snoop data kept after a
WriteDataCancel, dirty snoop data of a CopyBack whose CMO reaches Home, dirty CopyBack
data from an RN that the SF did not name as owner, and write or dirty CopyBack data
that hits a clean SLC copy. The last keeps a cancelled
write or clean CopyBack data from leaving a clean copy marked dirty.
On an SLC hit it overwrites the copy, which becomes dirty. On a miss, dirty snoop data
of a read or dataless request allocates under snoop_dirty, and all other data is
written downstream.

The first pass of such a write or CopyBack does not hold the way of the clean copy.
Another line's pass can therefore evict the copy before the data arrives, and the
place pass then misses and writes the data downstream with the request's QoS, also
when write_unique or copy_back allocation is on.

An SF victim is back-invalidated with SnpCleanInvalid to the RNs present in its
entry. Any dirty data is placed by a victim pass, which overwrites the SLC copy on a
hit and writes the line downstream on a miss. It does not allocate. The victim pass
waits for an eviction-queue entry of the same line.

A request to a line held in the SF victim buffer or the eviction queue waits until
that entry leaves. A victim-buffer entry leaves after its last snoop response and the
placing of its data (after the SN's Comp when written downstream). An eviction-queue
entry leaves after the SN's Comp for its write.

A line leaves the SLC only as a victim of an allocation in its set or by the
invalidations this document lists. Clean victims leave silently. A reference model
that cannot track victim choice must therefore accept both outcomes wherever a
response depends on whether a clean line is still held (a data source of Home or the
SN, or the cah_policy choice below). Likewise a request that arrives after another
line's pass chose its dirty line as the victim sees the line missing, because it
passes only after the eviction's Comp, even when the eviction write reaches the SN
after the request arrived.

Write flows
===========

We carry all write classes of the AMBA 5 CHI Architecture Specification, section
2.3.2 (Write transactions). The stash forms (WriteUniquePtlStash, WriteUniqueFullStash)
complete as WriteUniquePtl and WriteUniqueFull, and their stash target is
ignored. This is a stated subset. The Home choices come from the mode register
(mode_t) as read at the transaction's pass.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Choice
   * - dwt
     - Immediate writes use DWT where the line allows it.
   * - rsp_combined
     - CompDBIDResp instead of DBIDResp then Comp. CompPersist instead of CompCMO
       then Persist when both come from Home.
   * - down_combined
     - A non-persist CMO that reaches memory is sent downstream combined with the
       write, instead of alone after it.
   * - persist_from_sn
     - Persist comes from the SN instead of from Home.
   * - pcmo_alone
     - With Persist from the SN, a plain downstream write followed by
       CleanSharedPersistSep alone, instead of a combined write.
   * - observer
     - An observer sits downstream. Non-persist CMOs reach memory, and CompCMO waits
       for the SN.
   * - cah_policy
     - For WriteEvictOrEvict and CopyBacks with CAH set, CAH_ALWAYS_DATA (always
       CompDBIDResp), CAH_ALWAYS_COMP (always Comp alone) or CAH_COMP_IF_HELD (Comp
       alone when the SLC holds a clean or dirty copy).

SF changes and snoops
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Request
     - Snoop
     - New SF
   * - WriteUnique forms (plain, stash, CleanSh, CleanShPerSep)
     - SnpUnique to the other present RNs (Imprecise: SnpCleanInvalid to all others)
     - entry removed
   * - WriteUniqueZero
     - SnpMakeInvalid to the other present RNs (Imprecise: all others)
     - entry removed
   * - WriteNoSnp forms, WriteNoSnpZero
     - none
     - not read
   * - WriteBackFull, WriteBackPtl, WriteEvictFull, WriteEvictOrEvict
     - none
     - requester removed
   * - WriteCleanFull
     - none
     - unchanged
   * - WriteBackFullCleanInv, WriteBackFullCleanInvPoPA
     - SnpCleanInvalid to the other present RNs (Imprecise: all others)
     - entry removed
   * - WriteBackFullCleanSh, WriteBackFullCleanShPerSep
     - SnpCleanShared to an owner other than the requester (Imprecise: SnpCleanInvalid
       to all others)
     - requester removed
   * - WriteCleanFullCleanSh, WriteCleanFullCleanShPerSep
     - as WriteBackFullCleanSh
     - unchanged

Responses and what they wait for
--------------------------------

Home sends each response of a write once everything in its row has happened. The flow
tables list the steps in their usual order, and these rows decide which other orders
can occur.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Response from Home
     - Sent after
   * - DBIDRespOrd
     - The ordered write is allocated in the tracker. It replaces DBIDResp.
   * - DBIDResp
     - The pass (no DWT, separate responses).
   * - CompDBIDResp
     - As Comp, for an Immediate or Write Zero write without DWT, with
       rsp_combined set, not ordered and not waiting for the SN's Comp. The
       pass, for a CopyBack.
   * - Comp of an Immediate or Write Zero write
     - The last snoop response. With DWT also the SN's Comp. For an ordered
       write also its stream predecessor's Comp. For WriteNoSnpDef and writes
       with EWA clear also the SN's Comp for the downstream write, so these get
       DBIDResp and then Comp even with rsp_combined set. The other
       write-through cases (device memory with EWA set, a TagOp other than
       Invalid) do not wait for the SN and use CompDBIDResp under
       rsp_combined.
   * - Comp alone of a CopyBack
     - The pass.
   * - CompCMO
     - Comp, the last snoop response, and the write's data. The data is the
       requester's data or WriteDataCancel without DWT, the SN's Comp with DWT, and
       CompAck for a CopyBack answered with Comp alone. With observer set or a PoPA
       form, also the SN's CompCMO, or its Comp for a CMO sent alone. For a persist
       CMO, also the SN's Comp for the write that carried dirty data downstream, if
       there was one.
   * - Persist (from Home)
     - The SN's Comp for the CleanSharedPersist that Home sent after the data
       reached memory.
   * - CompPersist
     - Everything that CompCMO and Persist each wait for.

CompCMO, Persist and CompPersist carry the mapped SN errors of the flow, and the
RespErr mapped for poison when the SLC copy was poisoned at the pass. Where a CMO reaches
memory they also wait until the SN has finished each downstream request of the flow,
including its SnNotice (Persist) where the SN sends Persist.

Without DWT, Comp and CompDBIDResp do not wait for the write data, except where they
wait for the SN's Comp. When CompAck is expected, Home releases the line only after
it. Write data and CompAck follow the rules in Ordering.

Home sends the data of a downstream write as soon as the SN's DBIDResp or
CompDBIDResp has arrived. Where a step waits for the SN's Comp of that write, a
CompDBIDResp counts as that Comp only once both data beats have left on SN TXDAT.
This covers a CMO sent alone after the write and the CompCMO, Persist or CompPersist
that wait for it. After the SN's CompDBIDResp for a combined write and persist CMO,
the write data therefore goes before any of those.

Data placement without DWT
--------------------------

Once the requester's data has arrived and been merged in the write buffer, the line
is placed as follows:

- A CMO that reaches memory sends the merged line downstream (see the CMO flows), and
  the SLC copy is updated and made clean, or invalidated for the CleanInv forms. Over
  a poisoned SLC copy the data decides instead, as Poisoned SLC lines in the
  interface specification states.
- The write-through cases send the line downstream with any dirty SLC copy merged in,
  and invalidate the SLC copy. They are writes with a TagOp other than Invalid,
  WriteNoSnpDef, writes to device memory and writes with EWA clear.
- Other writes go to the SLC on a hit or an allocation, and downstream on a miss.

A line whose bytes are all valid goes down as a Full form, and any other as a Ptl form
with its byte enables. A write with TagOp Match goes downstream with TagOp Match and
ReturnNID set to the requester, so the SN returns TagMatch to the requester. Home has
no tag store, and writes carrying tags (TagOp Transfer or Update) take their tags
downstream.

Home sends a downstream write only after the requester's data has arrived, so a
cancelled write sends nothing downstream.

A write-through case that hits the SLC keeps the copy, clean or dirty, until its data
has arrived. The copy is invalidated then, and a dirty copy is merged under the data.
A poisoned copy is handled as a dirty one. A full-line write replaces every word of
it, so the downstream WriteNoSnpFull carries the requester's data without poison.
Comp is timed as for a clean or dirty copy.
After WriteDataCancel the copy stays as it was, still dirty where it was dirty, so a
later write to the line sees newer data at Home and does not take DWT.

DWT
---

DWT is used when dwt is set and Home holds no newer data and has sent no DBID response.
The pass therefore takes the no-DWT path when any of these holds:

- The SLC copy is dirty or poisoned.
- The SF is Owned or Imprecise, so dirty snoop data may come.
- The write is ordered (Order set to request order or endpoint order), whose
  DBIDRespOrd went out at allocation.
- The write is exclusive.
- The request is a CopyBack or a Write Zero, which DWT does not apply to.

A DWT write invalidates a clean SLC copy at its pass. Home sends the downstream
request at once, in parallel with any snoops (which can only go to clean sharers).
A write with ExpCompAck set sends its data to the SN as NCBWrData (not
NCBWrDataCompAck) and its CompAck to Home.

Immediate Write
---------------

Immediate writes are WriteNoSnpPtl, WriteNoSnpFull, WriteNoSnpDef, WriteUniquePtl,
WriteUniqueFull and the two stash forms.

No DWT, separate responses (rsp_combined clear):

.. list-table::
   :header-rows: 1
   :widths: 6 40 18 36

   * - Step
     - Message
     - Path
     - Condition
   * - 1
     - Write request
     - RN to Home
     -
   * - 2
     - Snoop
     - Home to RNs
     - WriteUnique forms with other RNs present
   * - 3
     - DBIDResp, or DBIDRespOrd for an ordered write
     - Home to RN
     -
   * - 4
     - NCBWrData or WriteDataCancel
     - RN to Home
     - NCBWrDataCompAck instead when ExpCompAck is set and Comp has arrived
   * - 5
     - Comp
     - Home to RN
     -
   * - 6
     - CompAck
     - RN to Home
     - ExpCompAck set and not sent in step 4
   * - 7
     - WriteNoSnpPtl, WriteNoSnpFull or WriteNoSnpDef, DoDWT clear
     - Home to SN
     - The line goes downstream (see Data placement)
   * - 8
     - DBIDResp then Comp, or CompDBIDResp
     - SN to Home
     - After step 7, the SN's choice
   * - 9
     - NCBWrData
     - Home to SN
     - After the SN's DBIDResp or CompDBIDResp
   * - 10
     - TagMatch
     - SN to RN
     - TagOp Match

With rsp_combined set and no DWT, steps 3 and 5 become one CompDBIDResp, except for
ordered writes and for writes whose Comp waits for the SN (see Responses and what
they wait for).

DWT:

.. list-table::
   :header-rows: 1
   :widths: 6 40 18 36

   * - Step
     - Message
     - Path
     - Condition
   * - 1
     - Write request
     - RN to Home
     -
   * - 2
     - Snoop
     - Home to RNs
     - WriteUnique forms with sharers present
   * - 3
     - WriteNoSnpPtl, WriteNoSnpFull or WriteNoSnpDef, DoDWT set, ReturnNID and
       ReturnTxnID the requester's, TagOp copied
     - Home to SN
     -
   * - 4
     - DBIDResp, with SnNotice (DBIDResp) to Home
     - SN to RN
     -
   * - 5
     - NCBWrData or WriteDataCancel
     - RN to SN
     -
   * - 6
     - Comp
     - SN to Home
     - May wait for step 5
   * - 7
     - Comp
     - Home to RN
     - After step 6 and the last snoop response, with the SN's RespErr
   * - 8
     - CompAck
     - RN to Home
     - ExpCompAck set
   * - 9
     - TagMatch
     - SN to RN
     - TagOp Match

TagOp Match is legal only on the plain Immediate writes. On any other request it is
logged as a protocol error and the request is served as if TagOp were Invalid.

Write Zero
----------

WriteNoSnpZero and WriteUniqueZero carry no data. The pass places a zero line in the
SLC on a hit or under write_zero, and otherwise Home sends WriteNoSnpZero downstream
after the pass. The responses are DBIDResp (or DBIDRespOrd) then Comp, or one
CompDBIDResp with rsp_combined set, and CompAck follows Comp when ExpCompAck is set.
No data follows the DBID response.

A Write Zero to device memory or with EWA clear is a write-through case. It
invalidates the SLC copy and always goes downstream. The SN answers WriteNoSnpZero
with one Comp or one CompDBIDResp, its choice, and Home sends no data for it.

CopyBack
--------

CopyBacks are WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull and
WriteEvictOrEvict. Home answers at the pass with CompDBIDResp, or with Comp alone
where WriteEvictOrEvict or CAH allows it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Request
     - cah_policy
     - Response
   * - CAH clear, not WriteEvictOrEvict
     - any
     - CompDBIDResp
   * - WriteEvictOrEvict, or CAH set
     - CAH_ALWAYS_DATA
     - CompDBIDResp
   * - WriteEvictOrEvict, or CAH set
     - CAH_ALWAYS_COMP
     - Comp
   * - WriteEvictOrEvict, or CAH set
     - CAH_COMP_IF_HELD
     - Comp if the SLC copy is clean or dirty, CompDBIDResp if it is poisoned
       or there is none

After CompDBIDResp the requester sends CopyBackWrData with the Resp of the state it
holds when it sends the data (UD_PD, UC, SC or I). After Comp alone it sends CompAck,
whatever ExpCompAck says, and drops the line (WriteCleanFull keeps it in UC). A copy
that a snoop invalidated while the WriteCleanFull was on its way stays invalid, and
one that a snoop left in SC stays SC, because a CopyBack never makes a copy unique.
Home releases the line after the data or the CompAck.

After WriteCleanFull the requester stays the owner in UC and may store to the line
again before Home has placed the data it wrote back. Home places that data as usual.
The SLC copy is then older than the owner's copy, which takes precedence as for any
named owner.

Comp alone is safe because CAH is legal only from a clean copy, and a clean RN copy
always equals the data held at Home (the SLC copy if valid, memory otherwise). For the
same reason clean CopyBack data is not written downstream.

The data is kept or dropped by the Resp it carries, never by SF presence:

.. list-table::
   :header-rows: 1
   :widths: 15 42 43

   * - Resp
     - SF named the requester as owner at the pass
     - SF did not name the requester as owner
   * - I
     - Dropped. An allocated way is undone.
     - Dropped.
   * - UC or SC
     - SLC hit left as it is, miss allocated clean under copy_back, otherwise
       dropped.
     - Dropped.
   * - UD_PD
     - SLC hit overwritten and dirty, miss allocated dirty under copy_back,
       otherwise written downstream.
     - Placed by a place pass (SLC hit overwritten, miss written downstream).

WriteBackPtl data (UD_PD with byte enables) is merged into the SLC copy on a hit and
written downstream as WriteNoSnpPtl on a miss. Any Resp not listed is a protocol
error, and the data is dropped.

UD_PD data of a CopyBack with a TagOp other than Invalid is a write-through case
instead (Data placement without DWT). It goes downstream with its TagOp and tags,
any dirty or poisoned SLC copy merged under it, and the copy is invalidated. Data
that the table drops is dropped with its tags, and the SLC is never allocated for
a CopyBack with tags.

Immediate Write with CMO
------------------------

These are WriteNoSnpPtlCleanInv, WriteNoSnpPtlCleanSh, WriteNoSnpFullCleanInv,
WriteNoSnpFullCleanSh, WriteUniquePtlCleanSh, WriteUniqueFullCleanSh,
WriteNoSnpPtlCleanInvPoPA and WriteNoSnpFullCleanInvPoPA. The write part runs as an
Immediate write, with DWT chosen by the same rule. The requester gets Comp for the
write and CompCMO for the CMO.

When the CMO reaches Home (observer clear, not PoPA), nothing goes downstream for the
CMO, and CompCMO follows as its row above says.

When the CMO reaches memory, the write's data and any dirty copy at Home go
downstream, and the CMO follows them:

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Path
     - down_combined
     - Downstream messages
   * - DWT
     - set
     - WriteNoSnpPtlCleanSh (or the Full, CleanInv and PoPA form matching the
       request) with DoDWT set. The SN sends DBIDResp to the RN, then Comp and
       CompCMO to Home.
   * - DWT
     - clear
     - WriteNoSnpPtl or WriteNoSnpFull with DoDWT set. After the SN's Comp, the CMO
       alone (CleanShared, CleanInvalid or CleanInvalidPoPA) and its Comp.
   * - No DWT
     - set
     - After the requester's data, the combined WriteNoSnp form with DoDWT clear,
       the SN's DBIDResp and Comp or CompDBIDResp, NCBWrData from Home, and the SN's
       CompCMO.
   * - No DWT
     - clear
     - After the requester's data, WriteNoSnpPtl or WriteNoSnpFull with DoDWT clear
       and its data, then after its Comp the CMO alone and its Comp.

After WriteDataCancel the downstream messages are those given under WriteDataCancel.

Immediate Write with Persist CMO
--------------------------------

These are WriteNoSnpPtlCleanShPerSep, WriteNoSnpFullCleanShPerSep,
WriteUniquePtlCleanShPerSep and WriteUniqueFullCleanShPerSep. The write part runs as
an Immediate write with the usual DWT rule. The CMO always reaches memory, and the
requester gets Comp, CompCMO and Persist (or Comp and CompPersist). down_combined does
not apply to persist CMOs.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - persist_from_sn
     - pcmo_alone
     - Downstream messages and Persist
   * - clear
     - any
     - The write (DWT or from Home) as a plain WriteNoSnpPtl or WriteNoSnpFull.
       After its Comp, Home sends CleanSharedPersist alone. Home sends CompCMO after
       the write's Comp and Persist after the Comp for CleanSharedPersist, or one
       CompPersist after the latter with rsp_combined set.
   * - set
     - clear
     - The write as the combined WriteNoSnpPtlCleanShPerSep or
       WriteNoSnpFullCleanShPerSep, ReturnNID the requester (DoDWT as chosen). The
       SN sends Comp and CompCMO to Home and Persist, with SnNotice (Persist), to
       the requester. With DoDWT clear the SN still sends its DBID response to Home.
       Home sends CompCMO.
   * - set
     - set
     - The write as a plain WriteNoSnpPtl or WriteNoSnpFull. After its Comp, Home
       sends CleanSharedPersistSep alone with ReturnNID the requester. The SN sends
       Comp to Home and Persist to the requester. Home sends CompCMO.

Persist from Home is thus sent only after the data has reached the point of
persistence. With observer set, CompCMO also waits for the SN's answer to the
persist CMO, as for any CMO.

CopyBack with CMO
-----------------

These are WriteBackFullCleanInv, WriteBackFullCleanSh, WriteCleanFullCleanSh and
WriteBackFullCleanInvPoPA without Persist, and WriteBackFullCleanShPerSep and
WriteCleanFullCleanShPerSep with Persist. The write part runs as a CopyBack, with CAH
and cah_policy choosing CompDBIDResp or Comp alone. The CMO part snoops as the SF
table says. The requester then gets CompCMO, and the persist forms also get Persist
from Home or the SN (or CompPersist), as the CMO tables above give.

When the CMO reaches Home, the CopyBack data is placed as for a plain CopyBack, and
CompCMO needs nothing downstream. Dirty snoop data that the CMO's snoops bring in is
kept at Home and put by a place pass, whatever the Resp of the CopyBack data. That
place pass comes after the CopyBack data has arrived, or after the snoop responses
for a CopyBack answered with Comp alone, which brings no data. This matters when the CopyBack data comes with Resp I because another RN took the line
first. When it reaches memory, dirty CopyBack data and
any dirty copy at Home go downstream without DWT, with the same downstream choices
as Immediate Write with CMO (non-persist) or Immediate Write with Persist CMO
(persist). CopyBack data with Resp UC, SC or I is dropped, as the Resp table of the
CopyBack flows says, so after a snoop took the line the downstream write carries Home's
dirty copy with its poison. If nothing dirty is to be written, the CMO goes downstream
alone. It is CleanShared, CleanInvalid or CleanInvalidPoPA, CleanSharedPersist for Persist from
Home, or CleanSharedPersistSep for Persist from the SN. A CopyBack answered with Comp
alone brings no data, so its CMO goes downstream after the CompAck, behind any dirty
SLC copy.

WriteDataCancel
---------------

An RN may send WriteDataCancel instead of the data of any Immediate write, with or
without CMO. CopyBack data cannot be cancelled. When Home receives WriteDataCancel:

- It sends Comp at once if Comp is still owed, and CompCMO at once if the CMO is not a
  persist CMO and reaches Home. The Comp carries OK. This holds for WriteNoSnpDef and
  writes with EWA clear too, whose Comp would otherwise wait for the SN, because
  nothing of the write goes downstream. A cancelled exclusive store also gets OK,
  since its write did not happen.
- Snoops already sent are still collected. Their dirty data is kept by a place pass,
  so the line's value is the one it had before the write.
- An SLC way that the pass allocated for the write is undone, and nothing of the
  write goes downstream. A cancelled write leaves the value of the line as it was.
  A cancelled write with TagOp Match gets no TagMatch.
- The CMO part still runs. For a CMO that reaches memory, Home merges the dirty data
  it holds (dirty snoop data over the SLC copy, or a dirty SLC copy) into one line
  and sends it downstream as one WriteNoSnpFull or WriteNoSnpPtl with DoDWT clear.
  After that write's Comp the CMO goes alone, whatever down_combined and pcmo_alone
  say. It is CleanShared, CleanInvalid or CleanInvalidPoPA, CleanSharedPersist for
  Persist from Home, or CleanSharedPersistSep for Persist from the SN. With no dirty
  data the CMO goes alone at once. The SLC copy ends clean, or invalid for the
  CleanInv forms. CompCMO, Persist or CompPersist wait for that write and that CMO.
  A poisoned SLC copy is not dirty data that Home can write. Only a full line of dirty
  snoop data goes downstream over it, as Poisoned SLC lines in the interface
  specification states.
- A requester with ExpCompAck set still sends CompAck after Comp.

With DWT the cancel goes to the SN, which still sends its Comp (and CompCMO) and may
still send TagMatch, and the flow goes on unchanged.

Ordering
========

Same-line serialization
-----------------------

Transactions on one line take their passes in the order they were accepted, and the
next one starts its pass only after the previous one is released. An entry is released
when all its responses have been sent, all expected messages (data, CompAck, snoop
responses, SN responses and notices) have arrived or have been aborted, and all moves
of its data out of the write buffer have been made. With DMT, a read waits for the
SN's SnNotice (CompData) and any CompAck. Home therefore sends no snoop for a line
before it has the CompAck of the previous transaction on that line.

Transactions on different lines are not ordered against each other, except within an
ordered write stream. The order of responses for different transactions to one RN,
and of snoops for different lines, is free.

Ordered write streams
---------------------

Writes with Order set to request order or endpoint order from one SrcID form a stream,
in the order they are accepted. An RN that needs the order must send the next ordered
write only after the previous one's DBIDRespOrd, so that a retry cannot reorder them.

- Each gets DBIDRespOrd as soon as it is allocated.
- A stream write is ready for its pass only after its stream predecessor's pass has
  succeeded without replay. This keeps later stream writes from holding all ways of a
  set that the predecessor needs, which would deadlock the stream.
- A stream write becomes observable only after its predecessor has. Its Comp is sent
  no earlier than the predecessor's Comp, and its entry is not released before that.

Message order rules
-------------------

- The RN sends write data only after the DBID response it answers (DBIDResp,
  DBIDRespOrd or CompDBIDResp, from Home or from the SN with DWT).
- The RN sends CompAck only after Comp or CompDBIDResp, and NCBWrDataCompAck only
  after both a DBID response and Comp. It never waits for CompCMO or Persist to send
  them.
- Home expects an RN's write data only after the DBID response it sent, and CompAck only
  after its Comp. A message that arrives early, or that no live transaction expects
  (including a snoop response from an RN that was not snooped), is logged as a
  protocol error and dropped.
- Home sends NCBWrData to the SN only after the SN's DBIDResp or CompDBIDResp.
- Home never sends CompCMO before Comp. The order of Persist from the SN, TagMatch
  from the SN and DMT CompData against Home's responses is free.
- CompCMO and Persist never precede the data at the point of persistence.

Races
-----

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - WriteBackFull racing a snoop that took the dirty line
     - The snooping transaction was accepted first. Its pass moved ownership, and the
       RN answered with SnpRespData_I_PD (or SnpRespData_SC_PD after a sharing
       snoop). The WriteBackFull's pass sees the RN not named as owner and answers
       CompDBIDResp. The data arrives with Resp I (or SC) and is dropped.
   * - A snoop crossing a CopyBack
     - The RN answers from its current state. The CopyBack's data later carries the
       state left by the snoop and is kept or dropped by it.
   * - CopyBack accepted before a request of another RN
     - The CopyBack's pass removes the RN, so the later request sends it no snoop.
       The later pass waits for the CopyBack's release, so it sees the written data.
   * - WriteEvictOrEvict answered with Comp alone
     - The RN sends CompAck and drops its clean copy. No snoop for the line reaches
       it before that CompAck, and no data is lost.
   * - WriteDataCancel on WriteUniquePtl after SnpUnique went out
     - Comp is sent at once. The snoop responses are still collected, and dirty data
       is placed at Home. The SF stays as the pass left it, with the snooped RNs and
       the requester absent.
   * - A request to a line in the SF victim buffer or the eviction queue
     - It waits for that entry to leave, then runs as if the back-invalidation or
       eviction had finished before it arrived.
   * - Two RNs' CleanUnique on one line, both in SC
     - The first accepted invalidates the second and gets Comp_UC. The second then
       finds the line Owned, sends SnpCleanInvalid to the first (whose dirty data
       comes to Home) and gets Comp_UC, ending in UCE. If both were exclusive, the
       first passes and the second fails, because the first cleared its monitor.
   * - DWT write, then a read of the line
     - The read's pass waits for the write's release, which follows the SN's Comp,
       so a memory read is ordered after the write at the SN.
   * - A retry storm with the tracker full
     - Each request without a credit gets RetryAck, and the credits are granted in
       the order that Protocol-credit retry gives.
   * - Mode or allocation register written during traffic
     - Applied from the next pass. A transaction keeps the choices made at its pass,
       and DBIDRespOrd at allocation does not depend on the mode.

Protocol-credit retry
=====================

A request's QoS class is the top two bits of its QoS field. A register sets how many
tracker entries each of the four classes reserves, and the remaining entries form a
shared pool. A request with AllowRetry set is accepted when all of these hold:

- No retry of its class is pending (from any RN).
- Its class has a free reserved entry, or the shared pool has a free entry. An entry
  held for a granted credit is not free.

Otherwise it gets RetryAck with PCrdType set to its class, and Home queues the
(RN, class) pair. A request with AllowRetry clear must carry a granted credit of its
class. It is always accepted and takes the entry held for that credit. One that has no
granted credit is logged as a protocol error and dropped.

Credits are granted from a queue of 64 pairs, which RetryAcks enter in the order they
are sent:

- The head of the queue gets PCrdGrant as soon as an entry that its class may use is
  free, and nothing is granted ahead of it.
- A granted credit holds its entry until the re-sent request arrives, or until the RN
  gives the credit back with PCrdReturn.
- A RetryAck given while the queue is full waits outside it, counted for its pair.
  So does every RetryAck given while earlier ones still wait outside, so that no
  later retry overtakes them. Waiting retries enter the queue as slots free, in
  round-robin order over pairs.
- The RN uses a credit for its oldest retried request of that class.
- PCrdGrant can reach the RN before the RetryAck it answers, and the RN must accept
  the two in either order.

Because a granted credit keeps its entry idle until the re-sent request arrives, the
entries held for credits are about the grant rate times the time a requester takes to
re-send. A requester should send a request that carries a granted credit ahead of its
new requests. One that queues it behind them can leave most of the tracker held for
credits under sustained oversubscription, and throughput then falls to what the
remaining entries allow.

While no more than 64 retries are pending, the queue holds them all in RetryAck
order, and a retried request gets its credit within 64 grants.

Whether a request is accepted depends on when entries are released, and release
waits for moves inside the slice (SLC writes, write buffer reads) that the ports do
not show. A testbench therefore cannot predict acceptance exactly. It follows the
slice's answer and may rely on these rules only:

- A request re-sent with a granted credit is accepted.
- A request that arrives while the slice is idle (``STATUS.busy`` reads 0 and no
  other request has been sent since) is accepted if its class may take an entry.
- RetryAck is sent only while, as the slice sees it, a retry of the request's class
  is pending or the class has neither a reserved entry nor a pool entry free. A
  testbench can check this only loosely.
- Every RetryAck is followed by one PCrdGrant for the same RN and class, in the
  order given above.

Errors in the flows
===================

Errors change a flow's message sequence only as this section describes. All errors
are logged. Where a RespErr is mapped, the mapping is that of the error registers.

Subordinate responses
---------------------

NDERR or DERR from the SN is mapped to the requester's response when that response is
still owed, and the data is not allocated (an allocated fill is undone). With DMT, the
SN's CompData carries the SN's RespErr to the requester, and Home logs the RespErr in
its notice. Poisoned data from the SN is carried on, with its poison, into the SLC and
the CompData, and is not an error response. The SN flags poison or bad parity that it
saw on DWT data in its Comp, and Home logs it without changing the requester's
RespErr.

After a DWT write that the SN answered with NDERR or DERR, or whose wait was
aborted, memory is not known for that line until a later write replaces it. Each
enabled byte may hold its old or its new value, so tests must not compare those
bytes or their poison. The same holds for every byte of the line after a
WriteNoSnpZero that failed in these ways. Home has no data of its own for it, so
it does not reissue the write.

Failed downstream writes
------------------------

A downstream write that carries Home's own data is handled as follows when the SN
answers it with NDERR or DERR or the write is aborted. Such writes are the Immediate
writes without DWT (write-through cases included), placed data, CopyBack data, the
dirty data that a CMO sends to memory (snoop data or a dirty SLC copy), an SLC dirty
victim and an SF victim.

1. Each response still owed to the requester that waits for this write is sent with
   the mapped RespErr, and the flow goes on.
2. Home keeps the line and reissues the write once. The reissue is the write alone.
   A CMO that the failed write carried or was to follow is not sent again, because
   the responses it owed have gone with the error.
3. If that also fails, the line is written into the SLC in the poisoned state, and no
   CMO is sent downstream for it. CompCMO, Persist or CompPersist still owed are sent
   with the mapped RespErr.

The entry that owns the data (tracker entry, SF victim buffer entry or eviction queue
entry) is released only after the reissue has succeeded or the line is in the SLC.
A later request to the line therefore sees either memory updated or the poisoned
copy.

Writes after the requester's completion
---------------------------------------

Home often answers the requester before its own downstream write has been answered.
Examples are a WriteUniquePtl without DWT that misses the SLC (Comp goes after the
last snoop response), a CopyBack answered at the pass, and a CMO flow that writes a
dirty SLC copy downstream and makes that copy clean. If such a write then fails, the
requester already holds its completion with OK and nothing more is owed to it.
Without the rules above the entry would be released, and memory would keep the old
value although the write completed without error. The reissue and the poisoned SLC
copy make a later read return the data poisoned instead.

The line is parked as follows:

- If the SLC holds the line (a hit, an allocated way or a copy that a CMO has just
  made clean), that way takes the poisoned line.
- Otherwise a place pass allocates a way for it, although the first pass did not
  allocate and whatever the allocation register and MemAttr say. The way is chosen
  as for any allocation, among ways that no live transaction holds and that are not
  poisoned, and a dirty victim goes to the eviction queue. The place pass replays
  while every way is held or the eviction queue has no entry for the victim. The
  last free entry is kept for the victims of lines put back from the queue, so
  such a line waits at most for a put-back ahead of it to write its line.
- If every way that is not held is poisoned, the line is dropped and its error record
  has severity uncontained.

Lines are parked one at a time, in an order that is not tied to the order of their
failures. When more lines of one set wait to be parked than ways can take them,
which of them are dropped is therefore not defined.

The parked line is barred from eviction like every poisoned line and leaves the SLC
only as Poisoned SLC lines describes.

A parked line is written into its way after the reads of the dirty victims that were
still waiting to be read out when its pass took the way, its own victim among them,
because the way may be one of theirs. It does not wait for victims evicted later,
which are of other ways, because the way stays held until the line is written. If
the SLC data unit takes each read and write of the eviction queue within *L* cycles
of its request, the write is taken within 2 x ``evict_depth`` x *L* + 2 cycles of
the pass (130 cycles for *L* = 8 in the default build), so a steady stream of
evictions cannot hold back the line or the requests that wait for it.

Silent subordinate
------------------

The flows rely on three rules of the SN:

- It answers every request within a bound below the watchdog limit, or sends nothing
  more for that request to anyone.
- With each message it sends straight to a requester (DBIDResp, CompData, Persist),
  it sends SnNotice of that kind to Home.
- It sends TagMatch to the requester together with its Comp or CompDBIDResp to Home.

The watchdog times each wait on the SN from the cycle the wait began, and aborts it at
the register limit. On an abort Home sends the requester only the messages still owed,
each with the RespErr mapped for a time-out:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Flow waiting on the SN
     - Messages Home sends
   * - DWT write, no DBIDResp notice
     - DBIDResp from Home. The requester's data or WriteDataCancel arrives at Home,
       and data is dropped. Then Comp, and any CompCMO, Persist or TagMatch still
       owed.
   * - DWT write, DBIDResp notice seen
     - Comp, and any CompCMO, Persist (without a Persist notice) or TagMatch still
       owed.
   * - DMT read, no CompData notice
     - CompData with all words poisoned.
   * - Read through Home
     - CompData with all words poisoned.
   * - Downstream CMO or persist CMO
     - CompCMO, Comp, Persist or CompPersist still owed.
   * - Downstream write with Home's data
     - As for a failed downstream write.

Waits on RNs are never aborted, because their data may still arrive. A wait past the
limit is logged and raises the interrupt.

Snoop filter errors
-------------------

A single-bit error in an SF way is corrected and does not change any flow. After a
double-bit error the way is invalidated and its set is marked imprecise until reset.
Each SF miss in that set then snoops all other RNs with an invalidating snoop, as
Snoops describes. A hit in that set is precise, because the lost way held another
line.
