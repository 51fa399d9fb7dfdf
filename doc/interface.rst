####################################
Juniata-HN interface specification
####################################

The design
==========

Juniata-HN is one home node slice of a coherent server mesh. The slice is the
point of coherence and of serialization for the lines that the mesh routes to
it. It keeps a precise snoop filter (SF) for the lines held by up to 16 request
nodes (RNs), a 512 KiB 16-way system level cache (SLC) and a 64-entry
transaction tracker. Below it sits one subordinate node (SN), the memory
controller, reached over four further channels.

The protocol is derived from the AMBA 5 CHI Architecture Specification, and
message and field names follow it. The bit encodings, field widths and a few
messages are our own, so the interface is CHI-derived, not compliant. The
encodings are declared once, in the package ``jun_pkg``, which spells the
names in capitals with underscores (WriteUniqueFull is ``WRITE_UNIQUE_FULL``).

We specify the slice as seen at its ports and registers. A testbench built from
this document, with RN, mesh and SN models, must be able to predict the
messages the slice sends and the memory image it leaves.

Build configuration
-------------------

The top module ``jun_hn`` takes its sizes from one parameter
``CFG`` of type ``jun_pkg::jun_cfg_t``, whose default value
``JUN_CFG_DEFAULT`` is the shipped build. We test the default build and the
three ranged fields across their ranges. The other fields keep their defaults.

.. list-table::
   :header-rows: 1
   :widths: 22 12 22 44

   * - Field
     - Default
     - Range
     - Meaning
   * - ``rn_count``
     - 16
     - 2 to 16
     - Request nodes served
   * - ``tracker_depth``
     - 64
     - 8 to 64
     - Tracker entries, which are also the DBIDs
   * - ``sf_sets``
     - 4,096
     - 64 to 4,096, power of two
     - SF sets
   * - ``sf_ways``
     - 16
     - fixed
     - SF ways per set
   * - ``sf_banks``
     - 16
     - fixed
     - SF RAM banks
   * - ``sf_victim_depth``
     - 8
     - fixed
     - SF victim buffer entries (back-invalidations in flight)
   * - ``slc_sets``
     - 512
     - fixed
     - SLC sets
   * - ``slc_ways``
     - 16
     - fixed
     - SLC ways per set
   * - ``slc_tag_banks``
     - 8
     - fixed
     - Banks of each SLC tag copy
   * - ``slc_data_banks``
     - 4
     - fixed
     - SLC data array banks
   * - ``evict_depth``
     - 8
     - fixed
     - SLC eviction queue entries
   * - ``sn_slots``
     - 32
     - fixed
     - Requests outstanding to the SN
   * - ``link_depth``
     - 8
     - 2 to 15
     - Receive buffer depth per channel, in flits
   * - ``excl_entries``
     - 32
     - fixed
     - Exclusive monitor entries
   * - ``error_records``
     - 8
     - 1 to 16
     - Error records readable over APB
   * - ``hn_node_id``
     - 32
     - 16 to 127
     - NodeID of the slice
   * - ``sn_node_id``
     - 48
     - 16 to 127
     - NodeID of the SN, different from ``hn_node_id``
   * - ``init_sets``
     - 0
     - 0 in a shipped build
     - Sets walked by the init sweep, zero for all of them. A smaller value
       leaves sets unwritten after reset and is used only by the formal
       harness of the tracker

Node IDs and addresses
----------------------

NodeIDs are 7 bits wide. RN *i* has NodeID *i*, for *i* from 0 to
``rn_count`` - 1. The slice and the SN take their NodeIDs from the
configuration. A snoop names its targets by a 16-bit mask instead of a NodeID,
and bit *i* of the mask is RN *i*.

Addresses are 52-bit byte addresses and lines are 64 bytes, so the line address
is ``addr[51:6]``. The slice serves whatever addresses reach it and does not
check which slice they belong to. The SF set is the low ``log2(sf_sets)`` bits
of the line address and the SLC set is ``addr[14:6]``. A mesh that interleaves
slices on low line-address bits therefore wastes sets, and it should select the
slice from higher bits.

The NS bit is carried as an attribute and is not part of the line's identity.
Two requests that differ only in NS name the same line. Requesters must use
one NS value for a line, and a snoop carries the NS of the request that caused
it. Neither the SF nor the SLC tags keep NS, so back-invalidation snoops and
victim write-backs carry NS 0. The SN must therefore select memory by address
alone.

Ports
=====

``jun_hn`` has the parameter ``CFG`` and four type parameters, ``req_flit_t``,
``rsp_flit_t``, ``dat_flit_t`` and ``snp_flit_t``, whose defaults are the
``jun_pkg`` structs of the same names. Testbenches use the defaults. All
outputs are driven from flops.

.. list-table::
   :header-rows: 1
   :widths: 28 8 18 46

   * - Port
     - Dir
     - Type or width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock, 400 MHz target
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asynchronous assertion, release synchronized to ``clk``
   * - ``rxreq_flit_valid``
     - in
     - 1
     - RXREQ flit present
   * - ``rxreq_flit``
     - in
     - ``req_flit_t``
     - Request from an RN
   * - ``rxreq_credit_return``
     - out
     - 1
     - One RXREQ link credit returned to the mesh
   * - ``rxrsp_flit_valid``
     - in
     - 1
     - RXRSP flit present
   * - ``rxrsp_flit``
     - in
     - ``rsp_flit_t``
     - CompAck or snoop response from an RN
   * - ``rxrsp_credit_return``
     - out
     - 1
     - One RXRSP link credit returned
   * - ``rxdat_flit_valid``
     - in
     - 1
     - RXDAT flit present
   * - ``rxdat_flit``
     - in
     - ``dat_flit_t``
     - Write data, WriteDataCancel or snoop response data from an RN
   * - ``rxdat_credit_return``
     - out
     - 1
     - One RXDAT link credit returned
   * - ``txrsp_flit_valid``
     - out
     - 1
     - TXRSP flit present
   * - ``txrsp_flit``
     - out
     - ``rsp_flit_t``
     - Response to an RN
   * - ``txrsp_credit_return``
     - in
     - 1
     - One TXRSP link credit given by the mesh
   * - ``txdat_flit_valid``
     - out
     - 1
     - TXDAT flit present
   * - ``txdat_flit``
     - out
     - ``dat_flit_t``
     - CompData beat to an RN
   * - ``txdat_credit_return``
     - in
     - 1
     - One TXDAT link credit given
   * - ``txsnp_flit_valid``
     - out
     - 1
     - TXSNP flit present
   * - ``txsnp_flit``
     - out
     - ``snp_flit_t``
     - Snoop, multicast by target mask
   * - ``txsnp_credit_return``
     - in
     - 1
     - One TXSNP link credit given
   * - ``sn_txreq_flit_valid``
     - out
     - 1
     - SN TXREQ flit present
   * - ``sn_txreq_flit``
     - out
     - ``req_flit_t``
     - Request to the SN
   * - ``sn_txreq_credit_return``
     - in
     - 1
     - One SN TXREQ link credit given by the SN
   * - ``sn_txdat_flit_valid``
     - out
     - 1
     - SN TXDAT flit present
   * - ``sn_txdat_flit``
     - out
     - ``dat_flit_t``
     - Write data or WriteDataCancel to the SN
   * - ``sn_txdat_credit_return``
     - in
     - 1
     - One SN TXDAT link credit given
   * - ``sn_rxrsp_flit_valid``
     - in
     - 1
     - SN RXRSP flit present
   * - ``sn_rxrsp_flit``
     - in
     - ``rsp_flit_t``
     - Response or notice from the SN
   * - ``sn_rxrsp_credit_return``
     - out
     - 1
     - One SN RXRSP link credit returned to the SN
   * - ``sn_rxdat_flit_valid``
     - in
     - 1
     - SN RXDAT flit present
   * - ``sn_rxdat_flit``
     - in
     - ``dat_flit_t``
     - Read data from the SN
   * - ``sn_rxdat_credit_return``
     - out
     - 1
     - One SN RXDAT link credit returned
   * - ``psel``
     - in
     - 1
     - APB select
   * - ``penable``
     - in
     - 1
     - APB access phase
   * - ``pwrite``
     - in
     - 1
     - APB write
   * - ``paddr``
     - in
     - 12
     - APB byte address, bits 1 and 0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error, asserted for unmapped offsets
   * - ``irq_err``
     - out
     - 1
     - Level error interrupt

The APB port has no ``pstrb``. A write always replaces the whole 32-bit register.

Link layer
==========

Each of the ten channels is a flit, a flit-valid and a credit return going the
other way. A flit is transferred in each cycle in which its valid is high,
and there is no ready signal. The receiver of a channel holds a buffer of
``link_depth`` flits and gives one credit for each free place.

* A transmitter sends a flit only while it holds a credit, and each flit uses
  one.
* A credit return is a one-cycle pulse worth one credit. A receiver may return
  one credit a cycle.
* After reset all transmitters hold zero credits.
* The slice gives its receive credits only after the init sweep has ended
  (``STATUS.init_done`` reads 1). It then returns ``link_depth`` credits on
  each receive channel, one a cycle, and one more each time a flit leaves a
  receive buffer.
* On RXDAT and SN RXDAT a flit leaves the receive buffer only while the write
  buffer bank it may land in has room, so credits on those channels can be held
  back for a few cycles under sustained single-beat traffic. No message ever
  waits on a tracker entry or on another message to be taken.
* The slice's transmitters start with zero credits and count the
  partner's credit returns from edge 3 after reset (Reset and
  initialization). A credit return seen at edge 1 or 2 is lost, so a partner
  gives its first credit no earlier than the cycle that ends at edge 3. It may
  give credits at any time after that, including during the init sweep, and
  may hold at most 15 of the slice's credits outstanding at once.
* A flit sent without a credit is a link error. Its effect is not specified,
  and an assertion in the slice's link receiver fires on it.

On any channel the slice sends at most one flit a cycle. The two beats of one
data message leave in order, beat 0 first, and no other flit is sent on that
channel between them. Beats that the slice receives may come in either order
and interleaved with the beats of other messages.

A reset in mid-traffic drops all credits given and taken. The link partners
(mesh and SN) are reset with the slice.

Flit formats
============

Each flit is a packed struct of ``jun_pkg`` whose first field is the most
significant. The tables give the bit positions within the flit. A field that a
message does not use is sent as zero and ignored on receipt.

Request flit
------------

``req_flit_t`` is 127 bits wide. It is used on RXREQ and SN TXREQ.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``qos``
     - [126:123]
     - 4
     - QoS value. The class is ``qos[3:2]``
   * - ``tgt_id``
     - [122:116]
     - 7
     - Target NodeID
   * - ``src_id``
     - [115:109]
     - 7
     - Source NodeID
   * - ``txn_id``
     - [108:101]
     - 8
     - Transaction ID chosen by the source
   * - ``return_nid``
     - [100:94]
     - 7
     - Where the SN sends a direct message (SN requests only)
   * - ``return_txn_id``
     - [93:86]
     - 8
     - TxnID the SN uses in a direct message (SN requests only)
   * - ``opcode``
     - [85:79]
     - 7
     - Request opcode
   * - ``size``
     - [78:76]
     - 3
     - Transfer size, 2\ :sup:`size` bytes (0 to 6, 7 reserved)
   * - ``addr``
     - [75:24]
     - 52
     - Byte address
   * - ``ns``
     - [23]
     - 1
     - Non-secure attribute
   * - ``allow_retry``
     - [22]
     - 1
     - Set on a first attempt. Clear on a request re-sent with a granted
       protocol credit
   * - ``order``
     - [21:20]
     - 2
     - Ordering requirement
   * - ``pcrd_type``
     - [19:16]
     - 4
     - Protocol credit type used by a re-sent request (the QoS class)
   * - ``mem_attr.allocate``
     - [15]
     - 1
     - Allocation hint
   * - ``mem_attr.cacheable``
     - [14]
     - 1
     - Cacheable
   * - ``mem_attr.device``
     - [13]
     - 1
     - Device memory
   * - ``mem_attr.early_write_ack``
     - [12]
     - 1
     - Early write acknowledgement allowed
   * - ``snp_attr``
     - [11]
     - 1
     - Snoopable
   * - ``do_dwt``
     - [10]
     - 1
     - Direct write transfer requested (SN requests only)
   * - ``lpid``
     - [9:5]
     - 5
     - Logical processor ID, used by the exclusive monitor
   * - ``excl``
     - [4]
     - 1
     - Exclusive access
   * - ``exp_comp_ack``
     - [3]
     - 1
     - The requester will send CompAck
   * - ``cah``
     - [2]
     - 1
     - Copy at Home (CopyBack requests)
   * - ``tag_op``
     - [1:0]
     - 2
     - Memory tag operation

Response flit
-------------

``rsp_flit_t`` is 51 bits wide. It is used on RXRSP, TXRSP and SN RXRSP.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``qos``
     - [50:47]
     - 4
     - QoS value
   * - ``tgt_id``
     - [46:40]
     - 7
     - Target NodeID
   * - ``src_id``
     - [39:33]
     - 7
     - Source NodeID
   * - ``txn_id``
     - [32:25]
     - 8
     - Transaction ID
   * - ``opcode``
     - [24:20]
     - 5
     - Response opcode
   * - ``resp_err``
     - [19:18]
     - 2
     - Error status
   * - ``resp``
     - [17:15]
     - 3
     - Cache state, or the notice kind in SnNotice
   * - ``dbid``
     - [14:7]
     - 8
     - Data buffer ID
   * - ``pcrd_type``
     - [6:3]
     - 4
     - Protocol credit type (RetryAck, PCrdGrant)
   * - ``data_fault``
     - [2]
     - 1
     - Set by the SN in its Comp when direct write data carried poison or bad
       parity
   * - ``tag_op``
     - [1:0]
     - 2
     - Tag operation (TagMatch)

Data flit
---------

``dat_flit_t`` is 387 bits wide and carries one 256-bit beat. It is used on
RXDAT, TXDAT, SN TXDAT and SN RXDAT.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``qos``
     - [386:383]
     - 4
     - QoS value
   * - ``tgt_id``
     - [382:376]
     - 7
     - Target NodeID
   * - ``src_id``
     - [375:369]
     - 7
     - Source NodeID
   * - ``txn_id``
     - [368:361]
     - 8
     - Transaction ID
   * - ``home_nid``
     - [360:354]
     - 7
     - NodeID to which the receiver of CompData sends CompAck
   * - ``opcode``
     - [353:350]
     - 4
     - Data opcode
   * - ``resp_err``
     - [349:348]
     - 2
     - Error status
   * - ``resp``
     - [347:345]
     - 3
     - Cache state
   * - ``dbid``
     - [344:337]
     - 8
     - Data buffer ID (CompData)
   * - ``beat``
     - [336]
     - 1
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
   * - ``tag_op``
     - [335:334]
     - 2
     - Tag operation
   * - ``tag``
     - [333:326]
     - 8
     - 4-bit memory tag per 16-byte granule
   * - ``tag_update``
     - [325:324]
     - 2
     - Tag update flag per 16-byte granule
   * - ``byte_enable``
     - [323:292]
     - 32
     - One bit per byte of the beat
   * - ``poison``
     - [291:288]
     - 4
     - One bit per 64-bit word of the beat
   * - ``parity``
     - [287:256]
     - 32
     - Even parity, one bit per byte
   * - ``data``
     - [255:0]
     - 256
     - Data

Snoop flit
----------

``snp_flit_t`` is 89 bits wide. It is used on TXSNP only. The mesh delivers
one copy to each RN named in ``tgt_mask``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``qos``
     - [88:85]
     - 4
     - QoS value
   * - ``src_id``
     - [84:78]
     - 7
     - NodeID of the slice
   * - ``txn_id``
     - [77:70]
     - 8
     - Snoop ID
   * - ``tgt_mask``
     - [69:54]
     - 16
     - Bit *i* set to snoop RN *i*
   * - ``opcode``
     - [53:49]
     - 5
     - Snoop opcode
   * - ``line_addr``
     - [48:3]
     - 46
     - Line address (``addr[51:6]``)
   * - ``ns``
     - [2]
     - 1
     - Non-secure attribute
   * - ``do_not_go_to_sd``
     - [1]
     - 1
     - The target must not keep the line in SD
   * - ``ret_to_src``
     - [0]
     - 1
     - The target must return data if it holds the line

Request opcodes
---------------

Every value not listed is outside our set. Opcode 0x00 is reserved for link
credit return flits, which this interface does not use (credits travel on their
separate wires). The opcodes that the slice sends to the SN are given in Write
flows.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Value
     - Opcode
     - Group
   * - 0x01
     - ReadNoSnp
     - Read
   * - 0x02
     - ReadOnce
     - Read
   * - 0x03
     - ReadClean
     - Read
   * - 0x04
     - ReadNotSharedDirty
     - Read
   * - 0x05
     - ReadShared
     - Read
   * - 0x06
     - ReadUnique
     - Read
   * - 0x07
     - ReadPreferUnique
     - Read
   * - 0x08
     - MakeReadUnique
     - Read
   * - 0x10
     - CleanUnique
     - Dataless
   * - 0x11
     - MakeUnique
     - Dataless
   * - 0x12
     - Evict
     - Dataless
   * - 0x13
     - CleanShared
     - Dataless, CMO
   * - 0x14
     - CleanSharedPersist
     - Dataless, CMO
   * - 0x15
     - CleanSharedPersistSep
     - Dataless, CMO
   * - 0x16
     - CleanInvalid
     - Dataless, CMO
   * - 0x17
     - CleanInvalidPoPA
     - Dataless, CMO
   * - 0x18
     - MakeInvalid
     - Dataless
   * - 0x1F
     - PCrdReturn
     - Gives back a granted protocol credit unused
   * - 0x20
     - WriteNoSnpPtl
     - Immediate write
   * - 0x21
     - WriteNoSnpFull
     - Immediate write
   * - 0x22
     - WriteNoSnpDef
     - Immediate write
   * - 0x23
     - WriteUniquePtl
     - Immediate write
   * - 0x24
     - WriteUniqueFull
     - Immediate write
   * - 0x25
     - WriteUniquePtlStash
     - Immediate write, completed as WriteUniquePtl
   * - 0x26
     - WriteUniqueFullStash
     - Immediate write, completed as WriteUniqueFull
   * - 0x28
     - WriteNoSnpZero
     - Write zero
   * - 0x29
     - WriteUniqueZero
     - Write zero
   * - 0x30
     - WriteBackPtl
     - CopyBack
   * - 0x31
     - WriteBackFull
     - CopyBack
   * - 0x32
     - WriteCleanFull
     - CopyBack
   * - 0x33
     - WriteEvictFull
     - CopyBack
   * - 0x34
     - WriteEvictOrEvict
     - CopyBack
   * - 0x40
     - WriteNoSnpPtlCleanInv
     - Immediate write with CMO
   * - 0x41
     - WriteNoSnpPtlCleanSh
     - Immediate write with CMO
   * - 0x42
     - WriteNoSnpFullCleanInv
     - Immediate write with CMO
   * - 0x43
     - WriteNoSnpFullCleanSh
     - Immediate write with CMO
   * - 0x44
     - WriteUniquePtlCleanSh
     - Immediate write with CMO
   * - 0x45
     - WriteUniqueFullCleanSh
     - Immediate write with CMO
   * - 0x46
     - WriteNoSnpPtlCleanInvPoPA
     - Immediate write with CMO
   * - 0x47
     - WriteNoSnpFullCleanInvPoPA
     - Immediate write with CMO
   * - 0x48
     - WriteNoSnpPtlCleanShPerSep
     - Immediate write with persist CMO
   * - 0x49
     - WriteNoSnpFullCleanShPerSep
     - Immediate write with persist CMO
   * - 0x4A
     - WriteUniquePtlCleanShPerSep
     - Immediate write with persist CMO
   * - 0x4B
     - WriteUniqueFullCleanShPerSep
     - Immediate write with persist CMO
   * - 0x50
     - WriteBackFullCleanInv
     - CopyBack with CMO
   * - 0x51
     - WriteBackFullCleanSh
     - CopyBack with CMO
   * - 0x52
     - WriteCleanFullCleanSh
     - CopyBack with CMO
   * - 0x53
     - WriteBackFullCleanInvPoPA
     - CopyBack with CMO
   * - 0x54
     - WriteBackFullCleanShPerSep
     - CopyBack with persist CMO
   * - 0x55
     - WriteCleanFullCleanShPerSep
     - CopyBack with persist CMO

Response opcodes
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Value
     - Opcode
     - Sent by and to
   * - 0x01
     - SnpResp
     - RN to slice
   * - 0x02
     - CompAck
     - RN to slice
   * - 0x03
     - RetryAck
     - Slice to RN
   * - 0x04
     - Comp
     - Slice to RN, SN to slice
   * - 0x05
     - CompDBIDResp
     - Slice to RN, SN to slice
   * - 0x06
     - DBIDResp
     - Slice to RN, SN to slice, SN to RN directly
   * - 0x07
     - PCrdGrant
     - Slice to RN
   * - 0x08
     - ReadReceipt
     - Slice to RN
   * - 0x09
     - DBIDRespOrd
     - Slice to RN
   * - 0x0A
     - CompCMO
     - Slice to RN, SN to slice
   * - 0x0B
     - Persist
     - Slice to RN, SN to RN directly
   * - 0x0C
     - CompPersist
     - Slice to RN
   * - 0x0D
     - TagMatch
     - SN to RN directly, slice to RN after an aborted wait on the SN
   * - 0x1E
     - SnNotice
     - SN to slice (``SN_NOTICE`` in the package, not a CHI message)

Data opcodes
------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Value
     - Opcode
     - Sent by and to
   * - 0x1
     - SnpRespData
     - RN to slice
   * - 0x2
     - CopyBackWrData
     - RN to slice
   * - 0x3
     - NonCopyBackWrData
     - RN to slice, slice to SN, RN to SN directly
   * - 0x4
     - CompData
     - Slice to RN, SN to slice, SN to RN directly
   * - 0x5
     - SnpRespDataPtl
     - RN to slice
   * - 0x6
     - WriteDataCancel
     - RN to slice, slice to SN, RN to SN directly
   * - 0x7
     - NCBWrDataCompAck
     - RN to slice

Snoop opcodes
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Value
     - Opcode
   * - 0x01
     - SnpShared
   * - 0x02
     - SnpClean
   * - 0x03
     - SnpOnce
   * - 0x04
     - SnpNotSharedDirty
   * - 0x05
     - SnpUnique
   * - 0x06
     - SnpCleanShared
   * - 0x07
     - SnpCleanInvalid
   * - 0x08
     - SnpMakeInvalid

Opcode 0 is reserved on the response, data and snoop channels as well. A flit
received with opcode 0 is dropped and logged as a protocol error.

Field encodings
---------------

``resp`` holds a cache state in bits [1:0] and the pass-dirty flag in bit 2.
In CompData and Comp it is the state granted to the requester. In SnpResp and
SnpRespData it is the state the snooped RN keeps. In CopyBackWrData it is the
state the RN held when it sent the data. RNs of this slice do not hold SD,
so the SD values are not used. In TagMatch, ``resp`` is 0b001 when every tag
matched and 0b000 when any did not.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Value
     - Name
     - Meaning
   * - 0b000
     - I
     - Invalid
   * - 0b001
     - SC
     - Shared clean
   * - 0b010
     - UC
     - Unique clean
   * - 0b011
     - SD
     - Shared dirty, never used
   * - 0b100
     - I_PD
     - Invalid, dirty data passed
   * - 0b101
     - SC_PD
     - Shared clean, dirty data passed
   * - 0b110
     - UD_PD
     - Unique dirty (UD in CopyBackWrData and CompData)
   * - 0b111
     - SD_PD
     - Never used

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Value
     - Meaning
   * - ``resp_err``
     - 0b00
     - OK
   * - ``resp_err``
     - 0b01
     - EXOKAY, an exclusive access passed
   * - ``resp_err``
     - 0b10
     - DERR, data error
   * - ``resp_err``
     - 0b11
     - NDERR, non-data error
   * - ``tag_op``
     - 0b00
     - Invalid, no tags carried
   * - ``tag_op``
     - 0b01
     - Transfer
   * - ``tag_op``
     - 0b10
     - Update
   * - ``tag_op``
     - 0b11
     - Match
   * - ``order``
     - 0b00
     - No ordering
   * - ``order``
     - 0b01
     - Reserved, handled as 0b00
   * - ``order``
     - 0b10
     - Request order. Writes from one source with this value form an ordered
       write stream
   * - ``order``
     - 0b11
     - Endpoint order, handled as 0b10

The slice has no tag store. A write with a TagOp other than Invalid is written
through to the SN with its tags, and TagOp Match makes the SN answer the
requester with TagMatch. This holds for CopyBack data with Resp UD_PD too.
CopyBack data that its Resp drops (UC, SC or I) is dropped with its tags. Data that the slice sends to an RN always carries
TagOp Invalid and zero tags. This is a stated subset.

Data beats
----------

A line is two beats of 256 bits. Beat 0 holds bytes 0 to 31 of the line and
beat 1 bytes 32 to 63. Within a beat, byte *k* is ``data[8k+7:8k]``.

* ``byte_enable[k]`` marks byte *k* as written. The slice writes exactly the
  bytes whose enables are set and does not check them against ``size``. Data
  that the slice or the SN returns for a read has all enables set.
* ``poison[w]`` covers the 64-bit word ``data[64w+63:64w]``, which is bytes
  8\ *w* to 8\ *w* + 7 of the beat.
* ``parity[k]`` is the XOR of the eight bits of byte *k*, so the byte and its
  parity bit hold an even number of ones. Parity of a byte whose enable is
  clear is ignored.
* ``tag[4g+3:4g]`` and ``tag_update[g]`` belong to the 16-byte granule *g*
  of the beat.

Data messages are always two beats, whatever their size. This includes
WriteDataCancel, whose byte enables are zero, and partial writes, whose
unwritten bytes have their enables clear. Write Zero requests carry no data.

Identifiers the slice fills
---------------------------

A DBID that the slice gives an RN is the index of the transaction's tracker
entry (0 to ``tracker_depth`` - 1). It is not reused before the entry is
released. A snoop's TxnID is the tracker entry index, or 64 plus the victim
buffer index (64 to 71) for a back-invalidation. The snoops of a transaction
therefore carry the same value as its DBID.

A request to the SN uses one of ``sn_slots`` slots. Its TxnID is
``{generation[2:0], slot[4:0]}``. The generation of a slot moves on each time
the slot is reused or aborted, and it takes only the values 2 to 7 (wrapping
from 7 to 2). An SN TxnID is therefore at least 64, which keeps the two
kinds of CompAck apart. A CompAck whose TxnID is below 64 names a tracker
entry, and one at 64 or above follows CompData that the SN sent directly.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Message
     - Fields
   * - Responses and CompData to an RN
     - ``tgt_id`` is the requester, ``src_id`` is ``hn_node_id``, ``txn_id``
       is the request's TxnID and ``qos`` the request's QoS. ``dbid`` is the
       tracker entry index in DBIDResp, DBIDRespOrd, CompDBIDResp, Comp and
       CompData, and zero otherwise. CompData has ``home_nid`` set to
       ``hn_node_id``.
   * - RetryAck
     - ``txn_id`` is the request's TxnID and ``pcrd_type`` its class.
   * - PCrdGrant
     - ``txn_id`` is zero, ``pcrd_type`` is the class granted and ``qos`` is
       the class in bits [3:2].
   * - Illegal-opcode completion
     - Comp with ``resp_err`` NDERR and ``dbid`` zero. The slice expects
       nothing more for that request.
   * - Snoop
     - ``src_id`` is ``hn_node_id`` and ``txn_id`` is the snoop ID. ``qos`` is
       the request's QoS, or zero for a back-invalidation.
   * - Request to the SN
     - ``tgt_id`` is ``sn_node_id``, ``src_id`` is ``hn_node_id`` and
       ``txn_id`` is the SN TxnID. ``allow_retry`` and ``order`` are zero.
       ``qos``, ``addr``, ``ns`` and ``mem_attr`` come from the request that
       caused it, also when a place pass or a CMO writes dirty data downstream
       for it. ``size`` is the request's on ReadNoSnp and on a direct write,
       and 6 on every other SN request. Victim write-backs (SLC evictions and
       dirty SF victim data) have ``qos`` zero and ``mem_attr`` cacheable. An SLC
       eviction is always WriteNoSnpFull, and SF victim data goes down as
       WriteNoSnpFull or WriteNoSnpPtl by the bytes the RN returned. A
       reissued write is the write alone with a new TxnID. A full or partial
       form goes again as WriteNoSnpFull or WriteNoSnpPtl, and a WriteNoSnpDef
       as WriteNoSnpFull when every byte of the data it sent was enabled and as
       WriteNoSnpPtl otherwise, also when its data never went out. It carries
       Home's own return IDs and TagOp Invalid, so the requester gets no
       second Persist or TagMatch. ``do_dwt``
       is set for a direct write. ``tag_op`` is the requester's TagOp on the
       write that carries the requester's data (or on the direct write), and
       Invalid on every other SN request.
   * - ``return_nid``, ``return_txn_id``
     - On a direct read, a direct write, a write with TagOp Match, and a
       CleanSharedPersistSep (alone or combined) whose Persist comes from the
       SN, they are the requester's NodeID and TxnID. On every other SN
       request they are ``hn_node_id`` and the SN TxnID.
   * - Write data to the SN
     - ``txn_id`` is the DBID from the SN's DBIDResp or CompDBIDResp, and
       ``qos`` and ``tag_op`` are those of the SN request. ``byte_enable``,
       ``poison`` and ``tag`` come from the buffered line, leaving out the bytes
       that Home read from memory, and a word with no enabled byte carries no
       poison. ``tag`` is zero with TagOp Invalid, and ``tag_update`` is the
       requester's with TagOp Update and zero otherwise. ``parity`` is
       regenerated from corrected data.
   * - TagMatch from the slice
     - Sent only when a wait on the SN for a write with TagOp Match is
       aborted before the SN's Comp or CompDBIDResp for that write has arrived,
       because the SN sends its TagMatch with either. ``resp`` is 0b000 (no
       match), ``tag_op`` is Match and ``resp_err`` is the ``SN_TIMEOUT`` value
       of ``RESPERR_MAP``. The tags were not checked, so the slice reports a
       failed match rather than let a tag fault pass unseen.

The SN fills its direct messages as follows. DBIDResp, Persist and TagMatch go
to ``return_nid`` with ``return_txn_id`` as TxnID. Direct CompData also sets
``home_nid`` to the slice's NodeID and ``dbid`` to the TxnID of the slice's
request. The requester then sends direct write data to the SN with the SN's
DBID as TxnID, and sends its CompAck to the slice with the CompData's DBID as
TxnID.

An RN fills write data with the DBID of the slice's DBID response as TxnID,
snoop responses with the snoop ID, and CompAck with the DBID of the Comp or
CompData it follows. The slice checks that write data and CompAck come from
the requester and that a snoop response comes from an RN that was snooped.

SN notices
----------

SnNotice is a response message we added. The SN sends it to the slice, on SN
RXRSP, with each DBIDResp, CompData and Persist that it sends directly to a
requester. The notice and the direct message are both sent or neither is, and
no order holds between them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``txn_id``
     - TxnID of the slice's request
   * - ``resp``
     - 0 for DBIDResp, 1 for CompData, 2 for Persist (``notice_e``)
   * - ``resp_err``
     - RespErr of the direct message

The slice uses notices to know what the requester has already received when
it aborts a wait on the SN, and to log errors that the SN reports directly.
``data_fault`` in the SN's Comp for a direct write tells the slice that the
SN found poison or bad parity in the data it received from the requester.

.. include:: flows.rst

Subordinate contract
====================

The SN model, and any memory controller placed below the slice, must keep the
following rules. The watchdog and the recovery rules depend on them.

* Each message that the SN owes is sent within 512 cycles of the message or
  last data beat that made it owed. Otherwise, from some point on, the SN sends
  nothing more for that request to anyone.
* The SN never sends RetryAck. The slice sends it at most ``sn_slots``
  requests at a time.
* It sends SnNotice with each DBIDResp, CompData and Persist that it sends
  directly to a requester.
* It checks parity on directly transferred write data, stores each word with a
  bad byte as poisoned, and sets ``data_fault`` in its Comp for that write when
  any enabled byte had bad parity or any word with an enabled byte arrived
  poisoned.
* It writes exactly the enabled bytes, keeps a poison bit per 64-bit word, and
  returns the stored poison bits with read data.
* It returns SN TXDAT link credits without waiting for its own SN RXRSP
  sends to be taken. Home holds SN RXRSP back while its queue of
  WriteDataCancel messages for dead slots has fewer than two free places.
* A write answered with WriteDataCancel leaves memory unchanged.
* Once it has answered a write with Comp or CompDBIDResp, a later request to
  the same line observes that write, even when the write's data arrives after
  the request.

The slice handles a late message to a dead slot (a TxnID of 64 or more that
names no live request) as follows. A late DBIDResp or CompDBIDResp is
answered with a WriteDataCancel, so the SN is never left waiting for data.
The SN ignores such a WriteDataCancel when the request carried no data
(WriteNoSnpZero). Other late messages are dropped. Both are logged as protocol
errors.

Pick wait
---------

A tracker entry is ready for its first pass once no older live entry holds its
line and, in an ordered write stream, every older write of the stream has
passed. Entries, SF victim buffer entries and eviction queue entries that want
a pass are numbered 0 to 79 in that order and grouped by eight. The turn goes
round the groups that hold a requester, and within a group round its members.
The requester that holds the turn keeps it until it is picked, which is in the
first cycle in which no pass in P1 to P3 conflicts with it. Other requesters
may take the cycles in which it waits, but one that starts to want a pass
meanwhile does not take the turn, even if it comes earlier in the round.

A ready entry is picked for P0 within 48 x *G* cycles of becoming ready, where
*G* is the number of groups that hold a requester in any cycle of the wait.
This is at most 480 cycles in the default build. The bound allows eight turns
per group and six cycles per turn: a conflicting pass holds the turn for at
most three cycles, and a pass taken in its first two cycles can hold it three
more.

SN slot report
--------------

An SN request holds its slot from the cycle it is accepted until its
completion is reported, and a direct read holds it further until its tracker
entry is released. The request has finished once every message it waits for
has arrived and its write data, if any, has left on SN TXDAT, or once its wait
is aborted. A finished request is reported within ``sn_slots`` + 1 cycles of
finishing, which is 33 cycles in the default build. The bound allows two
cycles for the request's Comp event, which reaches the flow sequencer before
the report, and one turn of the reports round the slots. The report frees the
slot in the next cycle, unless the request is a direct read whose entry is
still live, a failed write of Home's data that goes again or a second failure
that waits for its put-back.

Errors, containment and recovery
================================

The slice detects the faults below, contains them, and logs each in an error
record. The interrupt column gives the reset value of the fault's enable bit
in ``IRQ_ENABLE``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 28 12 12 10 8

   * - Fault
     - Detection
     - Action
     - RespErr seen
     - Record type
     - Severity
     - Interrupt
   * - SLC data, single bit
     - SECDED on read or scrub
     - Corrected in flight. The scrubber writes the corrected word back.
     - OK
     - SLC_DATA_CE
     - corrected
     - no
   * - SLC data, double bit
     - SECDED on read or scrub
     - Word poisoned. The scrubber writes it back poisoned.
     - by poison rule
     - SLC_DATA_UE
     - deferred
     - yes
   * - SLC tag, one copy
     - SECDED per way on both copies
     - Taken from the good copy and both copies rewritten at the pass
     - OK
     - SLC_TAG
     - corrected
     - no
   * - SLC tag, both copies
     - SECDED
     - Way treated as invalid. A dirty line in it is lost.
     - OK
     - SLC_TAG
     - uncontained
     - yes
   * - SF way, single bit
     - SECDED per way
     - Corrected and written back at the pass
     - OK
     - SF_CE
     - corrected
     - no
   * - SF way, double bit
     - SECDED per way
     - Way invalidated and set marked imprecise until the next reset
     - OK
     - SF_UE
     - deferred
     - yes
   * - Write buffer, single bit
     - SECDED on every read, merges included
     - Corrected
     - OK
     - DBUF_CE
     - corrected
     - no
   * - Write buffer, double bit
     - SECDED on read
     - Word poisoned
     - by poison rule
     - DBUF_UE
     - deferred
     - yes
   * - Data parity
     - Per enabled byte on RXDAT and SN RXDAT
     - The byte's word is poisoned under ``parity_poison``
     - by poison rule
     - PARITY
     - deferred
     - yes
   * - Poisoned data received
     - Poison bits, or RespErr DERR or NDERR on RN data
     - Carried on as poison
     - by poison rule
     - POISON
     - deferred
     - yes
   * - SN NDERR
     - RespErr of an SN response or notice
     - Read data not allocated, and poisoned under ``sn_error_poison``
     - map SN_NDERR
     - SN_NDERR
     - deferred
     - yes
   * - SN DERR
     - RespErr of an SN response or notice
     - Read data not allocated, and poisoned under ``sn_error_poison``
     - map SN_DERR
     - SN_DERR
     - deferred
     - yes
   * - Silent SN
     - Watchdog on each wait on the SN
     - Wait aborted, owed messages sent, slot generation moved on
     - map SN_TIMEOUT
     - SN_TIMEOUT
     - deferred
     - yes
   * - Poison or parity on direct write data
     - ``data_fault`` in the SN's Comp
     - None beyond the log. The SN stored the words poisoned
     - unchanged
     - DIRECT_DATA
     - deferred
     - yes
   * - Failed downstream write with the slice's data (victim write-backs
       included)
     - SN NDERR, DERR or watchdog
     - Line kept and write reissued once. On a second failure, line kept in
       the SLC as poisoned
     - mapped, if a response still waits for the write
     - SN_NDERR, SN_DERR or SN_TIMEOUT
     - deferred
     - yes
   * - Late, unexpected or malformed message
     - ID and state checks
     - Dropped, or answered as stated for late DBID responses and illegal
       opcodes
     - NDERR for an illegal opcode
     - PROTOCOL
     - info
     - yes
   * - Slow RN
     - Watchdog on each wait on an RN
     - Logged once per wait. Never aborted, because the data may still come
     - none
     - RN_TIMEOUT
     - info
     - yes

The severities mean:

* corrected: fixed in place, with no effect on any transaction.
* deferred: contained. The error is carried by poison or reported in a
  RespErr, or a structure works on in a degraded way (an imprecise SF set).
* uncontained: data may have been lost with no poison to mark it.
* info: a protocol event that affects no stored data.

A bit flip in an SF or SLC tag row takes effect when a pass reads the row, not
when the bit flips. A pass checks every way of the row it reads, so the first
pass that reads the set finds the flip, whatever its line. That pass takes the
action in the table above (for a double-bit SF way it invalidates the way and
marks the set imprecise) and writes the record with its own line as the
address. Passes of the set before it see the set as it was. A flipped way's
own line may therefore never appear in a record, and a pass between the flip
and the record may still take DWT. A write of the row by a pass that read it
before the flip replaces the flipped bits, so that flip takes no effect and
leaves no record.

RespErr of a completion
-----------------------

The RespErr that a requester sees is the most severe of the values below, in
the order NDERR, DERR, then EXOKAY or OK.

* A response that carries data with any poison bit set, in either beat, takes
  the ``POISON`` field of ``RESPERR_MAP``.
* A response that the slice sends after waiting for an SN response takes the
  mapped value of that response's error (``SN_NDERR`` or ``SN_DERR``), or
  ``SN_TIMEOUT`` if the wait was aborted.
* A response that does not wait for the SN takes its RespErr when it is
  granted TXRSP, the cycle before it leaves on TXRSP. It takes the mapped value
  when it is granted 3 or more cycles after the SN's answer counts for the flow
  (Responses and what they wait for), and may carry either value before that.
  A Comp or CompDBIDResp counts from the cycle it leaves the SN RXRSP receive
  buffer, or for a write of Home's data from the cycle its second data beat is
  on SN TXDAT if that is later. An error that the SN gives only on a DBIDResp
  or CompCMO counts from the request's report (SN slot report).
* A response sent before the SN answered keeps OK. A later failure of that
  write is handled by reissue and poisoning, never by a second response.
* Write data faults (parity, poison) never change a write's RespErr. The
  completion may already have gone (CompDBIDResp) before the data arrives, so
  the fault is carried as poison instead.
* An opcode outside our set completes with NDERR, whatever the map.
* A RespErr on a dataless SnpResp is ignored.

The reset value of ``RESPERR_MAP`` gives DERR for poisoned read data, so a
read of a poisoned word returns the data with its poison bit set and RespErr
DERR. Software can map it to OK, which is the usual CHI practice for deferred
errors.

Poison
------

Poison is kept per 64-bit word from the port where it enters to all the
places the word goes: the write buffer, the SLC (the poison bit sits under the word's
SECDED code), memory, and read data. A poisoned word in the SLC or in memory
stays poisoned until a write replaces all eight of its bytes.

* After a merge, a word is poisoned if any source that supplied one of its
  final bytes was poisoned in that word. Bytes that a source supplies but that
  a higher-precedence source overwrites do not count, so the result does not
  depend on arrival order.
* For example, the requester's data supplies bytes 0 to 3 of a word, poisoned SN
  data then fills bytes 4 to 7, and dirty snoop data replaces bytes 4 to 7 last.
  The word is not poisoned, just as when the snoop data comes before the SN
  data. One poison bit per word cannot tell these two orders apart, so the write
  buffer keeps the poison of each byte's source until the line leaves it. The
  dbuf unit test checks merges against a byte-level model and fails unless such
  a merge occurs.
* Data that the flow drops is no source of a merge. CopyBack data with Resp UC,
  SC or I that Home does not keep replaces no byte held at Home, so a poisoned
  word of Home's dirty copy stays poisoned when the owner's clean CopyBack data
  arrives after a snoop took the line. Faults on dropped data are only logged.
* Write data or snoop data that an RN sends with RespErr DERR or NDERR is
  treated as poisoned in every word of the beat that has an enabled byte.
* A poison bit on a word with no enabled byte is ignored and not logged, in the
  way that parity counts only for enabled bytes. So is an RN's RespErr on a
  beat with no enabled byte (WriteDataCancel).
* A fault on enabled bytes is logged when the data is received, even when the
  flow then drops the data (CopyBack data dropped by its Resp, the data of a
  failing exclusive store).
* With ``POISON_POLICY.parity_poison`` set, a byte with bad parity poisons its
  word. With it clear the fault is logged and the data passes unpoisoned.
* With ``POISON_POLICY.sn_error_poison`` set, read data that the SN returns
  with DERR or NDERR is poisoned in all words.
* Data that the slice makes up when it aborts a read (CompData for a silent
  SN) is poisoned in all words.
* The data bits of a poisoned word are not specified, and tests must not
  compare them.

Poisoned SLC lines
------------------

A downstream write of data held by the slice that fails twice leaves its line
in the SLC in the poisoned state, as Errors in the flows describes. A write
fails when the SN answers it with DERR or NDERR or when the watchdog aborts one
of its waits. A poisoned line behaves as follows.

* All its words read as poisoned, so a read returns the data poisoned with
  RespErr by the poison rule.
* It is never chosen as a victim. A pass that needs a victim in a set whose
  free ways are all poisoned takes the path that does not allocate.
* A write is placed once its data and the dirty snoop data of its snoops are
  in. If together they cover the whole line, they end the poisoned state as a
  full-line write does. Otherwise they merge into it and leave it poisoned in
  every word, even a word whose eight bytes the write replaces. A cancelled
  write brings only the snoop data. MakeUnique and MakeInvalid end the
  poisoned state too.
* A CMO that reaches memory, dataless or with a write or CopyBack, decides once
  the data of its flow is in. That data is the requester's write data that was
  neither cancelled nor dropped by its Resp, and the dirty snoop data. If it
  covers the whole line, it ends the poisoned state as a full-line write does.
  The line goes downstream, with the CMO after it or combined with it as for a
  copy that is not poisoned, and the SLC copy holds the new line, clean, or is
  invalidated for the CleanInv forms. Otherwise the copy stays in place, any
  bytes of that data merge into it as a partial write does, and nothing goes
  downstream for the line, neither data nor the CMO. A cancelled full write and
  a full CopyBack whose Resp drops its data therefore leave the copy poisoned.
* In both cases the CMO's completion carries the ``POISON`` RespErr, because the
  copy's data did not reach memory. When nothing goes downstream and the CMO is
  a persist CMO, the slice sends Persist itself with the same RespErr, also with
  ``persist_from_sn`` set, because the SN never sees the CMO. A dataless CMO
  that reaches Home completes with OK.

If no way can take the failed line, the line is dropped and its record has
severity uncontained. The put-back passes of one set need not follow the order
of the failures, so when more twice-failed lines of a set wait than there are
ways that can take them, any of them may be the one dropped. Tests must accept
any of them, and check that a dropped line reads from memory and has an
uncontained record. A line is still never dropped while a way of its set is
neither held nor poisoned. The eviction queue keeps its last free entry for
the dirty victim of a line put back from the queue. Any other pass that would
evict a dirty line, and a line parked into the queue from a tracker entry or an
SF victim buffer entry, waits while fewer than two entries are free. A put-back
that takes the last entry frees its own entry once its line is in the SLC, so
a queue full of lines waiting for their put-back still drains. The queue must
therefore have at least two entries.

Each failure writes a record. Bit 8 of the syndrome marks a reissued write,
and bit 9 a reissue that failed. The record of a failed reissue is written when
the put-back pass has placed or dropped the line, because only then is its
severity known, so the 16-cycle bound of Recovery bound counts from that pass.

Watchdog
--------

The watchdog times each wait separately, from the cycle in which that wait
began, in ticks of ``WDOG_TICK`` cycles. A wait begins when the slice sends the
message that the awaited message answers (the request, or the last beat of
write data). A wait that sees ``WDOG_LIMIT`` tick boundaries ends. It has
then lasted more than (``WDOG_LIMIT`` - 1) x ``WDOG_TICK`` cycles and at most
``WDOG_LIMIT`` x ``WDOG_TICK`` cycles.

While ``WDOG_LIMIT`` is zero no wait ends. Running waits hold their tick
counts, and waits that begin meanwhile hold at zero. Counting resumes when a
nonzero limit is written, and a wait whose count already reaches the new limit
ends at its next tick boundary.

* A wait on the SN that ends is aborted. The slice sends the requester the
  messages that the SN still owed, with RespErr mapped from ``SN_TIMEOUT``,
  writes one ``SN_TIMEOUT`` record for the SN request, and moves the slot's
  generation on. Errors in the flows gives the owed messages for each flow.
* A wait on an RN (write data, CompAck, snoop response) is never aborted,
  because the data may still arrive. It is logged once and raises the
  interrupt.

A back-invalidation of the SF victim buffer is a wait on RNs too, timed per
victim buffer entry with the same ``WDOG_TICK`` and ``WDOG_LIMIT``. As for the
snoops of a transaction, its wait begins in the cycle the snoop engine takes the
snoop, which can be before the snoop leaves on TXSNP, and ends when its last
snoop response has been collected. A back-invalidation wait that ends is handled
as the other RN waits:

* It is never aborted. The victim buffer entry keeps waiting for the responses.
* It writes one RN_TIMEOUT record (severity info) with the victim line as
  address, ``hn_node_id`` as source, the snoop ID (64 to 71) in syndrome bits
  [7:0] and 2 (snoop response) in bits [9:8].
* It sets ``IRQ_STATUS`` bit 15 (RN_TIMEOUT), and ``irq_err`` rises if
  ``IRQ_ENABLE`` bit 15 is set.

Waits on an RN, back-invalidations included, are timed one cycle late. The slice
sees the begin, the end and each tick boundary of such a wait one cycle after it
occurs, so the wait counts the same tick boundaries and ends at the same count as
stated above. Its end is detected, and ``IRQ_STATUS`` bit 15 is set, in the cycle
after the tick boundary that ends it.

The RN_TIMEOUT record of a wait names the transaction that waited, with the line and
requester it had when the wait ended, even if its tracker entry or victim buffer
entry is released and given out again before the record is written. A wait of a
later transaction in the same entry that ends before the earlier transaction's last
RN_TIMEOUT report has been taken is not recorded. It sets ``IRQ_STATUS`` bit 15 and
counts as an overflow, as a fault that finds no free record does.

A wait on an RN ends once and is recorded once, however long the awaited message
takes. A limit written below its count after it has ended does not end it again. A
transaction waits at most once for each kind of awaited message, so it writes at most
one RN_TIMEOUT record of each kind.

The limit must exceed the longest legal wait. For a direct write, the wait for
the SN's Comp includes the requester's time to send its data to the SN. The
reset values (2,048 cycles) cover the SN's 512-cycle bound, requester data
within 256 cycles, and direct messages delivered by the mesh within 64 cycles.
These are the testbench's limits.

Recovery bound
--------------

With the registers at their reset values, and the testbench's RNs answering
snoops and sending data and CompAck within 256 cycles, each transaction hit
by a fault sends its last response within 4,096 cycles. We count from the later
of the cycle its request was accepted and the cycle the fault was injected.
Its record is readable over APB within 16 cycles of the detection.

Error records
-------------

Each detected fault writes one record into the lowest-numbered free record.
An SN request that fails writes one SN_NDERR, SN_DERR or SN_TIMEOUT record,
for the most severe RespErr among its messages, or SN_TIMEOUT if a wait was
aborted.
Faults detected in the same cycle are recorded in any order, so tests compare
the set of records. When all records are valid the fault is not recorded. The
``overflow`` bit of each valid record of the same type is then set, and so is
``IRQ_STATUS.overflow``. Software frees a record by writing 1 to its ``valid``
bit, which also clears the record's other fields.

Record addresses are line addresses with bits [5:0] zero. The address, the
source NodeID and the syndrome depend on the type.

.. list-table::
   :header-rows: 1
   :widths: 18 24 22 36

   * - Type
     - Address
     - Source
     - Syndrome
   * - SLC_DATA_CE, SLC_DATA_UE
     - The line read, or zero for a row found by the scrubber
     - ``hn_node_id``
     - [2:0] word within the line. [15:8] the SECDED syndrome, whose value
       depends on the code and is not checked by tests
   * - DBUF_CE, DBUF_UE
     - The line whose data the buffer line holds
     - ``hn_node_id``
     - As for SLC_DATA_CE
   * - SLC_TAG, SF_CE, SF_UE
     - The line of the pass that found the fault
     - ``hn_node_id``
     - [3:0] way. [4] both tag copies failed. [15:8] the SECDED syndrome of
       the first failing copy
   * - PARITY, POISON
     - The line of the transaction, snoop or SN request that the data
       belongs to
     - The RN or SN that sent the data
     - [3:0] the words of the beat that were poisoned. [4] the beat. [5] set
       for SN RXDAT, clear for RXDAT
   * - SN_NDERR, SN_DERR
     - The line of the SN request
     - ``sn_node_id``
     - [7:0] SN TxnID. [8] write being reissued. [9] reissue failed
   * - SN_TIMEOUT
     - The line of the SN request
     - ``hn_node_id``
     - As for SN_NDERR
   * - DIRECT_DATA
     - The line of the direct write
     - The requester, whose data carried the fault
     - [7:0] SN TxnID
   * - PROTOCOL
     - The line of the transaction or SN request that the message names, or
       zero when it names none. For a request it is the request's line, and
       zero for opcode 0 and for a PCrdReturn
     - ``src_id`` of the message
     - [7:0] TxnID of the message. [12:8] reason. [15:13] channel (0 RXREQ, 1
       RXRSP, 2 RXDAT, 3 SN RXRSP, 4 SN RXDAT)
   * - RN_TIMEOUT
     - The line of the tracker entry or back-invalidation
     - The requester for a wait on write data or CompAck, ``hn_node_id`` for
       a wait on snoop responses
     - [7:0] tracker entry, or snoop ID (64 to 71) for a back-invalidation.
       [9:8] awaited message (0 write data, 1 CompAck, 2 snoop response)

A protocol error has one of these reasons:

.. list-table::
   :header-rows: 1
   :widths: 10 52 38

   * - Reason
     - Message
     - Handling
   * - 0
     - Request opcode outside our set
     - Comp with NDERR
   * - 1
     - Any flit with opcode 0
     - Dropped
   * - 2
     - Request whose SrcID is not an RN
     - Dropped
   * - 3
     - Request with ``allow_retry`` clear and no granted credit for its RN and
       class
     - Dropped
   * - 4
     - Message naming a live transaction that does not expect it from that
       source at that time (early, duplicate or of the wrong kind). A snoop
       response naming a snoop that has completed names the tracker entry
       behind it, if that entry is still live
     - Dropped
   * - 5
     - TxnID naming no live transaction, snoop or SN slot
     - Dropped
   * - 6
     - SN message to a dead slot
     - WriteDataCancel for a DBID response, else dropped
   * - 7
     - The two beats of one write data transfer disagree on data versus
       WriteDataCancel
     - Handled as WriteDataCancel
   * - 8
     - A field value that the message does not allow (a Resp that a snoop
       response or CopyBack data may not carry, TagOp Match on a request other
       than a plain Immediate write)
     - As the flows give for that message

An SN message with a nonzero opcode whose TxnID is 64 or more and names no live
request is reason 6, whatever the slot's history. Below 64 it is reason 5.

A snoop data message is one fault. Its protocol record is written at its beat with
DataID 0, and reason 8 takes precedence over reason 4 when both apply.

Interrupt
---------

``IRQ_STATUS`` has one bit per error type (bits 1 to 15, numbered as the
record type), bit 16 set by any uncontained fault, and bit 17 set when a fault
found no free record. A bit is set on detection whether or not a record was
written. ``irq_err`` follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle late.
It is high in each cycle after one in which any bit is set in both.

Reset and initialization
========================

There is one clock domain and one reset, so the only reset to test is the reset
of the whole slice. It can be asserted at any time and drops all state: the
tracker, SF, SLC contents (dirty lines included), buffers, error records,
counters, credits and all registers, which return to their reset values. Dirty
data held in the SLC is lost. A write that was in flight to the SN may or may
not have reached memory, and tests must not compare those lines after a reset
in mid-traffic. The mesh and SN models are reset with the slice, and the SN
keeps its memory.

Every output comes from a flop that ``rst_n`` clears at once. The
``*_flit_valid``, ``*_credit_return``, ``pslverr``, ``irq_err`` and ``pready``
outputs therefore go low as ``rst_n`` falls and stay low while it is low.

Call edge 1 the first rising edge of ``clk`` at which ``rst_n`` is high. The
synchronized reset is released at edge 2, and the output flops can change
from edge 3. ``pready`` is low before edge 3 and high from edge 3 until the
next reset. An APB access may start in any cycle after ``rst_n`` rises, the
first one included. Its access phase is held until ``pready`` is high and then
completes normally.

Init sweep
----------

When the reset is released the init sweep writes every SF set, both SLC tag
copies and every SLC data row with invalid or zero contents and correct check
bits. The SF sets and the data banks are walked in parallel. The sweep takes

  max(``sf_sets``, 2 x ``slc_sets`` x ``slc_ways`` / ``slc_data_banks``) + 16
  cycles at most,

which is 4,112 cycles in the default build. ``STATUS.init_done`` is then set,
and the link credits are given. No port accepts a transfer before that, because
no transmitter holds a credit. APB accesses are served during the sweep, and
register writes made then take effect normally.

Registers
=========

The registers sit on APB4 with zero wait states. Once ``pready`` has risen
after reset it stays high, so every later access phase lasts one cycle. A
write takes effect at the end of its access phase. A read returns the register
as it stood one cycle before its access phase ends, which is the setup phase
once ``pready`` is high. An access to an offset not in the map completes with
``pslverr`` asserted. It reads zero and writes nothing. Writes to read-only
registers and fields are ignored without an error, and reserved bits read zero.

.. list-table::
   :header-rows: 1
   :widths: 10 60

   * - Access
     - Meaning
   * - RW
     - Read and write
   * - RO
     - Read only
   * - W1C
     - Read. Writing 1 clears the bit, writing 0 has no effect
   * - WC
     - Read. Any write clears the register
   * - WO
     - Write only, reads zero

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 16 36

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4A554E48
     - Identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Interface version
   * - 0x008
     - ``CONFIG0``
     - RO
     - build
     - Build sizes
   * - 0x00C
     - ``CONFIG1``
     - RO
     - build
     - Build NodeIDs and sizes
   * - 0x010
     - ``STATUS``
     - RO
     - 0x00000000
     - Init and activity
   * - 0x020
     - ``MODE``
     - RW
     - 0x00000040
     - Home choices
   * - 0x024
     - ``ALLOC``
     - RW
     - 0x0000003A
     - SLC allocation policy
   * - 0x028
     - ``QOS_RESERVE``
     - RW
     - 0x01010101
     - Tracker entries reserved per QoS class
   * - 0x030
     - ``WDOG_TICK``
     - RW
     - 0x00000010
     - Watchdog tick in cycles
   * - 0x034
     - ``WDOG_LIMIT``
     - RW
     - 0x00000080
     - Watchdog limit in ticks
   * - 0x038
     - ``SCRUB_INTERVAL``
     - RW
     - 0x00000000
     - Cycles between scrubbed rows
   * - 0x040
     - ``RESPERR_MAP``
     - RW
     - 0x002B8000
     - RespErr per error type
   * - 0x044
     - ``POISON_POLICY``
     - RW
     - 0x00000003
     - Poison rules
   * - 0x050
     - ``IRQ_ENABLE``
     - RW
     - 0x0003DFE4
     - Interrupt enables
   * - 0x054
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - Interrupt causes
   * - 0x060
     - ``CE_COUNT0``
     - WC
     - 0x00000000
     - Corrected errors, SLC data and tags
   * - 0x064
     - ``CE_COUNT1``
     - WC
     - 0x00000000
     - Corrected errors, SF and write buffer
   * - 0x100 + 0x10 x *n*
     - ``ERR_STATUS(n)``
     - W1C, RO
     - 0x00000000
     - Record *n*: valid, overflow, type, severity
   * - 0x104 + 0x10 x *n*
     - ``ERR_ADDR_LO(n)``
     - RO
     - 0x00000000
     - Record *n*: address bits [31:0]
   * - 0x108 + 0x10 x *n*
     - ``ERR_ADDR_HI(n)``
     - RO
     - 0x00000000
     - Record *n*: address bits [51:32]
   * - 0x10C + 0x10 x *n*
     - ``ERR_INFO(n)``
     - RO
     - 0x00000000
     - Record *n*: syndrome and source
   * - 0x200
     - ``EVT_CTRL``
     - RW, WO
     - 0x00000001
     - Event counter control
   * - 0x204
     - ``EVT_CYCLES``
     - RO
     - 0x00000000
     - Cycles counted
   * - 0x208
     - ``EVT_PASSES``
     - RO
     - 0x00000000
     - Pipeline passes
   * - 0x20C
     - ``EVT_PICK_IDLE``
     - RO
     - 0x00000000
     - Cycles with no pass picked
   * - 0x210
     - ``EVT_HAZARD_STALLS``
     - RO
     - 0x00000000
     - Cycles lost to hazards
   * - 0x214
     - ``EVT_REPLAYS``
     - RO
     - 0x00000000
     - Replayed passes
   * - 0x218
     - ``EVT_REQUESTS``
     - RO
     - 0x00000000
     - Requests accepted
   * - 0x21C
     - ``EVT_RETRIES``
     - RO
     - 0x00000000
     - RetryAcks sent
   * - 0x220
     - ``EVT_GRANTS``
     - RO
     - 0x00000000
     - PCrdGrants sent

Records exist for *n* from 0 to ``error_records`` - 1. The offsets of records
beyond that are unmapped.

Changing registers at run time
------------------------------

``MODE``, ``ALLOC``, ``WDOG_TICK``, ``WDOG_LIMIT``, ``SCRUB_INTERVAL``,
``RESPERR_MAP``, ``POISON_POLICY``, ``IRQ_ENABLE`` and the clearing registers
may be written at any time, between transactions or under traffic. The slice
reads ``MODE`` and ``ALLOC`` at each transaction's pass, and a transaction
keeps the choices of its pass to the end. For the reference model this means
that a request accepted after the write's access phase uses the new value,
while one already in the tracker may use either. The same holds for
``RESPERR_MAP`` and ``POISON_POLICY``, and a wait already running is timed
against the new watchdog values from its next tick.

``QOS_RESERVE`` may be written only while ``STATUS.busy`` reads 0.

Identification and status
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 22 8 40

   * - Register
     - Bits
     - Field
     - Access
     - Description
   * - ``ID``
     - [31:0]
     - ``id``
     - RO
     - 0x4A554E48
   * - ``VERSION``
     - [31:16]
     - ``major``
     - RO
     - 1
   * - ``VERSION``
     - [15:0]
     - ``minor``
     - RO
     - 0
   * - ``CONFIG0``
     - [7:0]
     - ``rn_count``
     - RO
     - From ``CFG``
   * - ``CONFIG0``
     - [15:8]
     - ``tracker_depth``
     - RO
     - From ``CFG``
   * - ``CONFIG0``
     - [23:16]
     - ``sf_sets_log2``
     - RO
     - log2 of ``sf_sets``
   * - ``CONFIG0``
     - [31:24]
     - ``link_depth``
     - RO
     - From ``CFG``
   * - ``CONFIG1``
     - [6:0]
     - ``hn_node_id``
     - RO
     - From ``CFG``
   * - ``CONFIG1``
     - [14:8]
     - ``sn_node_id``
     - RO
     - From ``CFG``
   * - ``CONFIG1``
     - [23:16]
     - ``error_records``
     - RO
     - From ``CFG``
   * - ``CONFIG1``
     - [31:24]
     - ``sn_slots``
     - RO
     - From ``CFG``
   * - ``STATUS``
     - [0]
     - ``init_done``
     - RO
     - The init sweep has ended
   * - ``STATUS``
     - [1]
     - ``busy``
     - RO
     - A tracker entry, SN slot, victim buffer entry, eviction queue entry or
       retry credit (pending or granted) is live
   * - ``STATUS``
     - [2]
     - ``irq``
     - RO
     - Level of ``irq_err``
   * - ``STATUS``
     - [22:16]
     - ``live_entries``
     - RO
     - Tracker entries in use

In the default build ``CONFIG0`` reads 0x080C4010 and ``CONFIG1`` reads
0x20083020.

Mode and allocation
-------------------

``MODE`` has the layout of ``jun_pkg::mode_t`` and ``ALLOC`` that of
``jun_pkg::alloc_policy_t``. Write flows and SLC allocation give the effect of
each field.

.. list-table::
   :header-rows: 1
   :widths: 14 10 22 8 8 38

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``MODE``
     - [7]
     - ``dwt``
     - RW
     - 0
     - Use direct write transfer where a write allows it
   * - ``MODE``
     - [6]
     - ``rsp_combined``
     - RW
     - 1
     - Combined responses (CompDBIDResp, CompPersist)
   * - ``MODE``
     - [5]
     - ``down_combined``
     - RW
     - 0
     - A non-persist CMO sent to the SN combined with the write
   * - ``MODE``
     - [4]
     - ``persist_from_sn``
     - RW
     - 0
     - Persist comes from the SN, not from the slice
   * - ``MODE``
     - [3]
     - ``pcmo_alone``
     - RW
     - 0
     - CleanSharedPersistSep sent alone after a plain write
   * - ``MODE``
     - [2]
     - ``observer``
     - RW
     - 0
     - An observer sits downstream, so CompCMO waits for the SN
   * - ``MODE``
     - [1:0]
     - ``cah_policy``
     - RW
     - 0
     - 0 always CompDBIDResp, 1 always Comp, 2 Comp when the SLC holds a clean
       or dirty copy, 3 reserved (handled as 0)
   * - ``ALLOC``
     - [5]
     - ``read_fill``
     - RW
     - 1
     - Allocate read fills from memory
   * - ``ALLOC``
     - [4]
     - ``copy_back``
     - RW
     - 1
     - Allocate CopyBack data
   * - ``ALLOC``
     - [3]
     - ``write_unique``
     - RW
     - 1
     - Allocate WriteUnique data
   * - ``ALLOC``
     - [2]
     - ``write_no_snp``
     - RW
     - 0
     - Allocate WriteNoSnp data
   * - ``ALLOC``
     - [1]
     - ``snoop_dirty``
     - RW
     - 1
     - Allocate dirty snoop data
   * - ``ALLOC``
     - [0]
     - ``write_zero``
     - RW
     - 0
     - Allocate Write Zero lines

QoS reservations
----------------

``QOS_RESERVE`` holds four 8-bit fields, ``class0`` in [7:0] up to ``class3``
in [31:24]. Each field, reset value 1, is the number of tracker entries kept
for requests of that class. The shared pool is the rest of the tracker. A class
may take a new entry while it holds fewer entries than its reservation, or
while the pool has a free entry.

When the fields add up to more than ``tracker_depth``, they are clipped from
the highest class down. Class 3 keeps its field up to ``tracker_depth``, and
each lower class keeps what its field asks for up to what is left. The pool is
then empty. A class left with no reserved entry and no pool cannot be
accepted, so software must avoid that.

Watchdog and scrubber
---------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 8 10 38

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``WDOG_TICK``
     - [15:0]
     - ``cycles``
     - RW
     - 16
     - Cycles per tick. Zero is handled as 1
   * - ``WDOG_LIMIT``
     - [15:0]
     - ``ticks``
     - RW
     - 128
     - Ticks before a wait ends. Zero holds every wait
   * - ``SCRUB_INTERVAL``
     - [23:0]
     - ``cycles``
     - RW
     - 0
     - Cycles between two scrubbed rows. Zero turns the scrubber off

The scrubber reads, corrects and rewrites one SLC data row (one line) every
``SCRUB_INTERVAL`` cycles, walking all rows in turn. It repairs single-bit
errors and rewrites a word with an uncorrectable error as poisoned, logging
each as for a read.

Error policy
------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 8 10 36

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``RESPERR_MAP``
     - [15:14]
     - ``poison``
     - RW
     - 0b10
     - RespErr for data carrying poison
   * - ``RESPERR_MAP``
     - [17:16]
     - ``sn_nderr``
     - RW
     - 0b11
     - RespErr for an SN NDERR
   * - ``RESPERR_MAP``
     - [19:18]
     - ``sn_derr``
     - RW
     - 0b10
     - RespErr for an SN DERR
   * - ``RESPERR_MAP``
     - [21:20]
     - ``sn_timeout``
     - RW
     - 0b10
     - RespErr for an aborted wait on the SN
   * - ``POISON_POLICY``
     - [0]
     - ``parity_poison``
     - RW
     - 1
     - A byte with bad parity poisons its word
   * - ``POISON_POLICY``
     - [1]
     - ``sn_error_poison``
     - RW
     - 1
     - SN read data with DERR or NDERR is poisoned

Each ``RESPERR_MAP`` field holds a ``resp_err`` value and sits at bits
[2t+1:2t], where t is the error type. The value 0b01 is handled as OK.

Error types, used in records, in ``IRQ_ENABLE`` and ``IRQ_STATUS``, and in
``RESPERR_MAP``:

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Type
     - Name
     - Fault
   * - 1
     - SLC_DATA_CE
     - SLC data single-bit error
   * - 2
     - SLC_DATA_UE
     - SLC data double-bit error
   * - 3
     - SLC_TAG
     - SLC tag error
   * - 4
     - SF_CE
     - SF single-bit error
   * - 5
     - SF_UE
     - SF double-bit error
   * - 6
     - PARITY
     - Data parity error
   * - 7
     - POISON
     - Poisoned data received
   * - 8
     - SN_NDERR
     - NDERR from the SN
   * - 9
     - SN_DERR
     - DERR from the SN
   * - 10
     - SN_TIMEOUT
     - Wait on the SN aborted
   * - 11
     - DIRECT_DATA
     - Poison or parity on direct write data
   * - 12
     - PROTOCOL
     - Late, unexpected or malformed message
   * - 13
     - DBUF_CE
     - Write buffer single-bit error
   * - 14
     - DBUF_UE
     - Write buffer double-bit error
   * - 15
     - RN_TIMEOUT
     - Wait on an RN past the limit

Severities are 0 corrected, 1 deferred, 2 uncontained and 3 info.

Interrupt registers
-------------------

``IRQ_ENABLE`` (RW) and ``IRQ_STATUS`` (W1C) share one layout.

.. list-table::
   :header-rows: 1
   :widths: 12 20 14 54

   * - Bits
     - Field
     - Enable reset
     - Description
   * - [15:1]
     - ``type``
     - types 2, 5 to 12, 14 and 15
     - Bit t for error type t
   * - [16]
     - ``uncontained``
     - 1
     - Any fault of severity uncontained
   * - [17]
     - ``overflow``
     - 1
     - A fault found no free record

Bit 0 is reserved.

Corrected-error counters
------------------------

Each counter is 16 bits wide and stops at 0xFFFF. A write to the register
clears both of its counters.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 8 48

   * - Register
     - Bits
     - Field
     - Access
     - Description
   * - ``CE_COUNT0``
     - [15:0]
     - ``slc_data``
     - WC
     - SLC_DATA_CE faults
   * - ``CE_COUNT0``
     - [31:16]
     - ``slc_tag``
     - WC
     - SLC_TAG faults of severity corrected
   * - ``CE_COUNT1``
     - [15:0]
     - ``sf``
     - WC
     - SF_CE faults
   * - ``CE_COUNT1``
     - [31:16]
     - ``dbuf``
     - WC
     - DBUF_CE faults

Error record registers
----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 8 50

   * - Register
     - Bits
     - Field
     - Access
     - Description
   * - ``ERR_STATUS(n)``
     - [0]
     - ``valid``
     - W1C
     - The record holds a fault. Writing 1 frees the record
   * - ``ERR_STATUS(n)``
     - [1]
     - ``overflow``
     - RO
     - A later fault of the same type found no free record
   * - ``ERR_STATUS(n)``
     - [7:4]
     - ``type``
     - RO
     - Error type
   * - ``ERR_STATUS(n)``
     - [9:8]
     - ``severity``
     - RO
     - Severity
   * - ``ERR_ADDR_LO(n)``
     - [31:0]
     - ``addr``
     - RO
     - Address bits [31:0]
   * - ``ERR_ADDR_HI(n)``
     - [19:0]
     - ``addr``
     - RO
     - Address bits [51:32]
   * - ``ERR_INFO(n)``
     - [15:0]
     - ``syndrome``
     - RO
     - Syndrome, by type
   * - ``ERR_INFO(n)``
     - [22:16]
     - ``source``
     - RO
     - NodeID of the source

Event counters
--------------

The event counters are 32 bits wide and wrap. They count while
``EVT_CTRL.enable`` is set, and from the end of the init sweep only. A counted
cycle or event shows in the counter one cycle later, because the counter is
incremented at the end of the cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 8 48

   * - Register
     - Bits
     - Field
     - Access
     - Counts
   * - ``EVT_CTRL``
     - [0]
     - ``enable``
     - RW
     - Reset 1. Counting enabled
   * - ``EVT_CTRL``
     - [1]
     - ``clear``
     - WO
     - Writing 1 clears all event counters
   * - ``EVT_CYCLES``
     - [31:0]
     - ``count``
     - RO
     - Cycles
   * - ``EVT_PASSES``
     - [31:0]
     - ``count``
     - RO
     - Passes entering the pipeline, replayed ones included
   * - ``EVT_PICK_IDLE``
     - [31:0]
     - ``count``
     - RO
     - Cycles in which the pick stage issued no pass
   * - ``EVT_HAZARD_STALLS``
     - [31:0]
     - ``count``
     - RO
     - Cycles in which a pass was ready but all ready passes were held back by
       set or bank hazards
   * - ``EVT_REPLAYS``
     - [31:0]
     - ``count``
     - RO
     - Passes that replayed
   * - ``EVT_REQUESTS``
     - [31:0]
     - ``count``
     - RO
     - Requests accepted into the tracker
   * - ``EVT_RETRIES``
     - [31:0]
     - ``count``
     - RO
     - RetryAck messages sent
   * - ``EVT_GRANTS``
     - [31:0]
     - ``count``
     - RO
     - PCrdGrant messages sent

Targets
=======

Each target is measured by the make target named, on the default build.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Target
     - Condition and requirement
     - Make target
   * - Bandwidth
     - Eight RN models each write back lines of their own that the SLC holds,
       alternating each WriteBackFull with a ReadUnique that takes back a line
       written back earlier, 8 requests in flight per RN. Every WriteBackFull
       hits the SLC, and an SN model answers in 40 cycles. Over 20,000
       consecutive cycles, starting with the first RXREQ flit, RXDAT carries at
       least 18,000 beats (0.9 a cycle).
     - ``make bandwidth``
   * - Latency
     - A WriteUniqueFull (cacheable, EWA set, Order none, TagOp Invalid) that
       misses the SF, with ``dwt`` clear and ``rsp_combined`` set, the init
       sweep done, the tracker empty and a TXRSP credit held. Cycles are
       counted on ``clk``. Cycle 0 is the cycle in which ``rxreq_flit_valid``
       is high with the request, and ``txrsp_flit_valid`` is high with its
       CompDBIDResp in cycle 8 or earlier.
     - ``make latency``
   * - Retry fairness
     - A grant is one PCrdGrant sent on TXRSP. From the RetryAck of a request
       to the PCrdGrant for its RN and class, at most 64 grants are sent,
       that one included, while no more than 64 retries are pending.
     - ``make test``
   * - Recovery
     - A random run with faults injected on 1% of transactions (single and
       double SRAM bit flips, poisoned flits, parity faults, NDERR and DERR
       from the SN, a silent SN) has no hang. Each affected transaction
       completes with the RespErr given above within the recovery bound, and
       all faults are logged.
     - ``make recovery``
   * - Clock
     - 400 MHz (2.5 ns) on ASAP7 at the slow corner, after synthesis and after
       routing, with no negative setup or hold slack.
     - ``make synth``, ``make pnr``
