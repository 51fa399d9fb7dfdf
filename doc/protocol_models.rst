Protocol models
===============

We check the slice's coherence protocol and its request pipeline with two Murphi
models in ``dv/murphi``. Both are checked by rumur and run by ``make model``. Each
model stops at the first error it finds and prints the trace that leads to it.

Message model
-------------

``hn_messages.m`` holds three request nodes, Home and the subordinate on one line.
Home has the snoop filter entry (presence per RN, owner, imprecise flag), the SLC
copy (valid, dirty, poisoned, barred from eviction), the tracker, the exclusive
monitor, protocol-credit retry, the SF victim buffer and the SLC eviction queue. The
subordinate holds memory, which is also the point of persistence, and serves three
request slots (the transaction, the victim write and the back-invalidation write).

RN 0 and RN 1 are caching agents. RN 2 is an I/O agent that issues the WriteUnique
forms and never caches. Every message type has one slot per RN and direction, and
slots are delivered in any order. A message sent into a full slot, or one that its
receiver does not expect in its state, is an error. Data takes two values, and a
reference variable follows the last ordered write. Write data is chosen freely at
each write, so a stale value shows up on some path whenever one can be returned.

Home takes one transaction per line at a time, as the tracker does. The pass is one
atomic step that writes the SF and picks the flow, with the Home choices (DWT,
combined responses, combined downstream write, persist source, observer, SLC
allocation, Comp alone for WriteEvictOrEvict) picked freely per pass. The victim
buffer and the eviction queue run beside the transactions, and passes wait for them.

The model checks these properties:

- At most one RN is in UC or UD, and then every other RN is in I.
- The SF names the unique owner and lists every cached copy, unless the set is
  imprecise or the copy is being snooped away or written back.
- Every cached copy and every CompData without an error holds the last ordered write.
  Valid CopyBack data is the latest value (WriteCleanFull excepted, see below).
- When Home is idle and no RN holds the line dirty, the SLC copy and memory hold the
  last ordered write. A poisoned line in memory is exempt.
- Persist, CompPersist and an observed CompCMO are sent only when memory holds the
  value that the CMO covers.
- A partial write merges with the latest data.
- A retried request gets its credit before a full round of grants passes it over.
- No request is left hanging (deadlock check, see below).

Pipeline model
--------------

``hn_pipeline.m`` runs PK and P0 to P3 clock by clock on one SF set and one SLC set,
each of two ways, with three lines that map to that set. It holds the tracker
entries, the held-way mask, the SF victim buffer with its back-invalidation and
placement pass, the eviction queue, replays, blocking on a buffer entry, undo passes
and the ordered-write streams. A pass reads the tables at P1 and writes them at P3.
PK applies the two filters the architecture states (a pass ahead on the same set that
has not written, and a P3 write meeting this pass's P1 read in the shared bank). There
is no bypass. A read pass allocates an SF way and holds it until CompAck. A write pass
invalidates the SF way and allocates an SLC way, which stays without its line until
the data arrives or an undo pass removes it. A CopyBack pass is the same as a write
pass here.

The model checks these properties:

- A pass never reads its set while a pass ahead on that set has not written it.
- No RAM read and write meet in the bank.
- A held way is never chosen as a victim, and keeps its line until its entry leaves.
- A line has at most one SF way and at most one SLC way. A line in the victim buffer
  is not in the SF, and a line in the eviction queue is not in the SLC.
- A cached line is in the SF or the victim buffer.
- A read never hits an SLC way that is still waiting for its data.
- No request is left hanging.

Runs
----

``make model`` runs the default scope of each file. The other scopes were run by
hand, by changing the scope constants at the top of the file. Times are on 8 cores
with rumur's default options.

.. list-table::
   :header-rows: 1

   * - Model and scope
     - States
     - Time
     - Result
   * - Messages, default: RN 0 reads unique and writes back, RN 1 reads shared,
       RN 2 writes partial lines, every Home choice, silent subordinate, failed
       victim writes, one tracker entry, two requests in flight
     - 2,134,052
     - 56 s, 137 s on 2 threads
     - no error
   * - Messages with SF double-bit errors and back-invalidation instead of
       subordinate faults
     - 2,926,178
     - 253 s on 2 threads
     - no error
   * - Messages with every WriteUnique form but the CMO forms, no subordinate faults
     - 2,583,512
     - 184 s on 2 threads
     - no error
   * - Messages with the CMO and persist write forms, no subordinate faults
     - stopped at 5,250,000
     - 290 s on 2 threads
     - no error found
   * - Messages with the CMO and persist write forms and a silent subordinate, no
       victim faults
     - stopped at 410,000
     - 300 s on 2 threads, beside other jobs
     - no error found
   * - Messages with every caching request (CleanUnique, MakeUnique, Evict, the
       CopyBacks and exclusives), two tracker entries, three requests in flight, no
       Home choices, no faults
     - stopped at 6,450,000
     - 290 s on 2 threads
     - no error found
   * - Pipeline, default: two entries, reads and writes, any victim choice
     - 4,424,437
     - 39 s, 66 s on 2 threads
     - no error
   * - Pipeline with three entries, ordered writes only
     - 569,174
     - 4 s
     - no error

Each fix and choice in the constants was checked both ways. With it cleared, the
model finds the counterexample listed below. In the pipeline model, removing PK's set
filter, either held-way mask or the P2 buffer compare also makes the check fail.

What the models leave out
-------------------------

- Three or more requests in flight at once in the message model. Two are enough for
  every race on one line (a requester and the request that meets it), and a third
  made each scope too large for five minutes.
- The three request nodes have fixed roles in the default scope, so CleanUnique,
  MakeUnique, the exclusive monitor and most CopyBacks are checked only in the wider
  caching scope, and the CMO and persist forms only in their own scope. Both were
  stopped before completing, so they only show that no error was reached.
- Other lines and sets in the message model, and the rest of the address map. Stores
  to other lines that would clear a monitor are not modelled.
- The read forms beyond ReadShared and ReadUnique, the dataless CMOs sent by an RN,
  WriteNoSnp (which on a snoopable line is the same flow as WriteUnique without the
  snoops), TagMatch, the stash forms and partial CopyBacks. The CMO forms carried are
  WriteUniqueFullCleanSh, WriteUniqueFullCleanShPerSep and
  WriteBackFullCleanShPerSep.
- The subordinate sends Comp for a write only after the data has arrived, and its own
  CompDBIDResp is not modelled. Home's downstream write is one step (request and
  data). An early Comp from the subordinate only moves its own ordering duty, which
  is the subordinate contract.
- Poison and parity on data flits, SRAM errors other than the SF double-bit error, and
  NDERR on Home's own writes. Silence covers the failure path that loses data.
- Link credits, the pipeline's timing in the message model, and the request channel
  beyond one slot per RN.
- QoS classes. Retry has one class. With one tracker entry and two requests in
  flight the pointer order has at most one retried request to rank. The wider caching
  scope ranks two.
- The pipeline model has no data values and no snoops, and its victim choice is free,
  which covers pLRU. A pass that replayed waits until a way or buffer entry is freed
  instead of spinning, because spinning with nothing changed only repeats the replay.
- Neither model uses a liveness property. rumur's liveness check took longer than the
  runs themselves, so a hang is caught by the deadlock check instead. Silent RN stores
  and drops happen only while nothing is in flight, so a stuck request leaves a state
  with no progress. A livelock that keeps changing state while other requests are
  served would not be found.

Decisions
---------

The architecture left these open. The message model relies on each of them. Each is
a rule in the specification, except where the table in the next section gives the
specification a different rule.

- ReadShared sends SnpShared with DoNotGoToSD to the SF owner only. It grants UC when
  the SF lists no other RN, otherwise SC. Dirty snoop data is placed at Home (SLC hit,
  allocation by register, or memory) and returned as CompData SC.
- ReadUnique sends SnpUnique to every other RN the SF lists. Dirty snoop data is
  passed on as CompData UD_PD and not written at Home.
- CompData goes only after every snoop response of the pass has arrived.
- CleanUnique sends SnpCleanInvalid to every other listed RN and makes the requester
  the SF owner, even if it lost its copy while the request waited. Such a requester
  stays in I on Comp UC.
- MakeUnique sends SnpMakeInvalid. WriteUniqueZero sends SnpMakeInvalid. Every other
  WriteUnique form sends SnpCleanInvalid, because the requester may still cancel and
  a discarded dirty copy would be lost.
- On an imprecise SF set, a miss snoops every other RN with the flow's invalidating
  snoop (SnpCleanInvalid for ReadShared), and the set counts as precise for the line
  afterwards.
- WriteBackFullCleanShPerSep sends SnpCleanShared to the SF owner when the owner is
  another RN (every other RN on an imprecise miss), so that the persist covers the
  latest data.
- For a WriteUnique form without DWT, a separate DBIDResp goes at the pass, and Comp
  or CompDBIDResp goes once every snoop response has arrived. With DWT, Comp goes once
  the subordinate's Comp and every snoop response have arrived.
- An observed CMO with nothing to write (for example after WriteDataCancel) sends
  CleanShared alone to the subordinate, and CompCMO waits for its Comp.
- A failed exclusive CleanUnique gets Comp with response SC, sends no snoop, leaves
  the SF as it was and sets the requester's monitor. A successful one clears every
  monitor on the line.
- A request that carries a granted credit is always accepted. Any other request gets
  RetryAck while a retry is pending. PCrdGrant goes to the first RN with a pending
  retry at or after the pointer, and the pointer then moves past it. An RN must accept
  PCrdGrant ahead of its RetryAck.
- After WriteCleanFull the requester keeps UC and may store again before Home has
  placed the older data. Home places it as usual. The owner's copy takes precedence.

Where the models differ from the specification
-----------------------------------------------

The specification stands where the two disagree. The table gives each difference and
why the model's result still holds, or what it leaves unchecked.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Case
     - Model
     - Specification
     - Effect on the result
   * - Snoop for the WriteUnique forms other than WriteUniqueZero
     - SnpCleanInvalid
     - SnpUnique
     - Holds. Both snoops leave the target in I and allow the same responses, so a
       dirty copy still comes to Home and is kept after a cancel.
   * - Order of PCrdGrant
     - Round-robin over RNs from a pointer
     - The queue, in RetryAck order
     - The acceptance rule and the absence of a lost or second grant hold. The grant
       order, the 64-entry queue and the retries waiting outside it are not checked.
   * - Snoop on a miss in an imprecise set
     - The flow's own snoop to every other RN (SnpUnique for ReadUnique,
       SnpCleanShared for WriteBackFullCleanShPerSep)
     - SnpCleanInvalid to every other RN, SnpMakeInvalid where the flow uses it
     - Holds for ReadUnique, whose two snoops allow the same responses. For
       WriteBackFullCleanShPerSep the specification also invalidates the copies, and
       the dirty data still reaches Home before the persist. Only the weaker snoop is
       checked there.
   * - Imprecise state after that miss
     - Cleared for the line
     - The set stays imprecise until reset, and every later miss snoops all other RNs
     - Holds, because the later snoops find no copy and are answered with SnpResp_I.
       Those repeated snoops racing with other requests are not checked.
   * - Failing exclusive CleanUnique
     - Comp_SC in every case
     - Comp_SC if the requester is present in the SF, Comp_I otherwise
     - Holds, because the requester keeps its state on either response. Comp_I is
       not checked.
   * - CleanUnique whose copy was snooped away
     - The requester stays in I as the SF owner
     - The requester ends in UCE
     - Holds, because I with ownership and UCE both hold no data. Partial stores from
       UCE are not modelled.
   * - Failed downstream write of Home's own data
     - The line is parked in the one SLC copy the model has
     - The line takes a way chosen as for an allocation
     - Holds for the data and for the responses, which go with the error at the first
       failure before the write alone is reissued, as in the specification. The way
       choice and the drop of a line with no free way are not checked, and only
       silence is modelled as the failure.

Counterexamples
---------------

Each case below becomes a directed test. D0 is the older value and D1 the newer.

Unplanned CopyBack after an SF double-bit error (fixed in the design):
RN 0 reads unique and the SLC allocates the fill (D0). RN 0 stores D1. A double-bit
error invalidates the SF way. RN 0 sends WriteBackFull, the pass finds no owner and
the valid data goes downstream only. The SLC still holds D0, which the next read
returns.

Abort after a direct DBIDResp (fixed in the design):
RN 2 sends WriteUniquePtl and Home chooses DWT. The subordinate sends DBIDResp to RN 2
and falls silent. The watchdog aborts the wait and Home sends its own DBIDResp, the
second one for the request.

Lost victim write (fixed in the design):
RN 2 writes D1 into the SLC, dirty. The SLC evicts the line and the subordinate falls
silent on the victim write. The eviction queue drops the line, memory keeps D0, and a
later read returns D0 as good data.

Lost downstream write of Home's own data (fixed in the specification):
RN 2 sends WriteUniquePtl without DWT, and the line misses the SLC, so the partial
write goes downstream. Home sends Comp, then the subordinate falls silent on the
write. The watchdog aborts the wait, nothing more is owed to RN 2, and the entry is
released. Memory keeps D0 although the write completed without error. The same holds
for any write Home sends downstream from a buffer line or from an SLC copy it has
just made clean (persist and observed CMO flows). The model carries the fix: send any
Comp, CompCMO or Persist still owed with an error, retry the write alone once, and if
it fails again keep the line in the SLC poisoned and barred from eviction, as for
victims. The specification now states this rule for every write
of Home's own data, including a line that has no SLC way yet (Errors in the flows,
Writes after the requester's completion).

Discarded owner data on a cancelled WriteUniqueFull (led to the snoop choice above):
RN 0 holds the line UD with D1. RN 2 sends WriteUniqueFull and Home sends
SnpMakeInvalid, so RN 0 drops D1. RN 2 sends WriteDataCancel. Memory keeps D0.

Back-invalidation overtaking an older victim (fixed in the design):
RN 0 holds D1 dirty and the SLC holds D0 dirty. The SF evicts the line and the
back-invalidation returns D1. The SLC then evicts D0. The placement of D1 misses the
SLC and goes downstream, and the older victim write of D0 lands after it.

CopyBack with persist after losing the line (led to the SnpCleanShared rule above):
RN 1 holds the line UD with D1 and sends WriteBackFullCleanShPerSep. RN 0's
ReadUnique is served first and takes D1 as UD. The CopyBack data then comes with
Resp I and is dropped, and Home sends the persist CMO alone. The subordinate persists
D0 and sends Persist while RN 0 still holds D1.

Observed CMO with nothing to write (led to the CleanShared rule above):
RN 2 sends WriteUniqueFullCleanSh with an observer downstream, and cancels. No write
goes downstream, so nothing answers for the observer and CompCMO is never sent.

Ordered writes holding every way (fixed in the design):
Three ordered writes of one stream to three lines of one set are allocated in stream
order. PK takes the second and third first, and they allocate both SLC ways. The
first write finds every way held and replays for ever, while the others wait for it
to complete.
