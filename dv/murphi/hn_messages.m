-- CONSTANTS

const
  RN_COUNT: 3;
  TRACKER_ENTRIES: 1;
  IO_RN: 2;                     -- issues the WriteUnique forms and never caches
  MAX_OUTSTANDING: 2;           -- requests in flight at once, over all RNs

  -- Scope of this run
  CACHING_OPS_ALL: false;       -- else RN 0 owns and writes back, RN 1 only reads
  WRITE_FORMS_ALL: false;       -- else WriteUniquePtl alone
  HOME_CHOICES_ALL: true;       -- else no DWT or combined responses
  CMO_FORMS: false;             -- the CMO and persist write forms
  SF_EVENTS: false;             -- SF double-bit error and back-invalidation
  SN_FAULTS: true;              -- silent subordinate on Home's requests
  VICTIM_FAULTS: true;          -- NDERR or silence on SLC victim writes

  -- Fixes in the design. Clearing one reproduces the failure it prevents.
  COPYBACK_UNPLANNED_TO_SLC: true;
  ABORT_SENDS_ONLY_OWED: true;
  VICTIM_WRITE_RETRY: true;
  BACKINV_WAITS_EVICTION: true;

  -- Proposed fix: Home's own downstream write that fails is retried once and then
  -- parked poisoned in the SLC, as for victims. Without it a write that already got
  -- Comp can be lost.
  DOWNSTREAM_WRITE_RETRY: true;

  -- Choices made here. Clearing one shows why it was needed.
  WRITE_UNIQUE_FULL_SNOOP_CLEAN: true;
  COPYBACK_CMO_SNOOPS_OWNER: true;

-- TYPES

type
  Rn: 0..RN_COUNT-1;
  Data: 0..1;
  QueueIndex: 0..TRACKER_ENTRIES-1;
  QueueCount: 0..TRACKER_ENTRIES;
  GrantCount: 0..RN_COUNT;
  UsedCount: 0..TRACKER_ENTRIES+3;

  CacheState: enum {I, SC, UC, UD};
  Op: enum {ReadShared, ReadUnique, CleanUnique, MakeUnique, Evict,
            WriteBackFull, WriteCleanFull, WriteEvictFull, WriteEvictOrEvict,
            WriteBackFullCleanShPerSep,
            WriteUniqueFull, WriteUniquePtl, WriteUniqueZero,
            WriteUniqueFullCleanSh, WriteUniqueFullCleanShPerSep};
  Snoop: enum {SnpNone, SnpShared, SnpUnique, SnpCleanShared, SnpCleanInvalid, SnpMakeInvalid};
  DataMsg: enum {NoData, CopyBackData, NcbData, Cancel};
  Cmo: enum {CmoNone, CleanShared, CleanSharedPersist, CleanSharedPersistSep};
  ReadKind: enum {ReadNone, ReadToHome, ReadDirect};
  PersistSource: enum {PersistHome, PersistSnCombined, PersistSnAlone};
  JobId: enum {JobTxn, JobEvict, JobBackInv};

  RnNode: record
    state: CacheState;
    data: Data;

    -- request in progress
    busy: boolean;
    op: Op;
    excl: boolean;
    exp_ack: boolean;
    retried: boolean;
    credit: boolean;
    got_dbid: boolean;
    dbid_from_sn: boolean;
    dbid_gen: boolean;
    got_comp: boolean;
    got_compcmo: boolean;
    got_persist: boolean;
    sent_data: boolean;
    sent_ack: boolean;

    -- inbound channels
    rx_snoop: Snoop;
    rx_dbid: boolean;
    rx_dbid_sn: boolean;
    rx_dbid_gen: boolean;
    rx_comp: boolean;
    rx_compdbid: boolean;
    rx_comp_state: CacheState;
    rx_comp_err: boolean;
    rx_data: boolean;
    rx_data_state: CacheState;
    rx_data_value: Data;
    rx_data_err: boolean;
    rx_compcmo: boolean;
    rx_persist: boolean;
    rx_comppersist: boolean;
    rx_retry: boolean;
    rx_pcrd: boolean;

    -- outbound channels
    tx_req: boolean;
    tx_req_credit: boolean;
    tx_data: DataMsg;
    tx_data_value: Data;
    tx_data_valid: boolean;
    tx_data_dirty: boolean;
    tx_data_to_sn: boolean;
    tx_data_gen: boolean;
    tx_ack: boolean;
    tx_snpresp: boolean;
    tx_snpresp_dirty: boolean;
    tx_snpresp_value: Data;
  end;

  SnJob: record
    busy: boolean;
    rn: Rn;
    gen: boolean;
    write: boolean;
    dwt: boolean;
    wvalue: Data;
    wpoison: boolean;
    cmo: Cmo;
    combined: boolean;
    read: ReadKind;
    grant: CacheState;
    dbid_sent: boolean;
    data_in: boolean;
    cancelled: boolean;
    dvalue: Data;
    write_done: boolean;
    write_err: boolean;
    cmo_done: boolean;
    persist_sent: boolean;
    read_done: boolean;
    rvalue: Data;
    rpoison: boolean;
    silent: boolean;
  end;

  Txn: record
    busy: boolean;
    rn: Rn;
    op: Op;
    excl: boolean;
    all_snoop: boolean;
    snp: array[Rn] of boolean;
    sdirty: boolean;
    sdata: Data;

    -- decided at the pass
    dwt: boolean;
    combined_rsp: boolean;
    combined_down: boolean;
    observer: boolean;
    allocate: boolean;
    persist_src: PersistSource;
    planned: boolean;
    grant: CacheState;

    -- owed to the requester
    owe_comp: boolean;
    owe_compcmo: boolean;
    owe_persist: boolean;
    snoop_phase_done: boolean;

    -- expected from the requester
    wait_data: boolean;
    wait_ack: boolean;
    got_data: boolean;
    cancelled: boolean;
    wvalue: Data;
    wvalid: boolean;
    wdirty: boolean;

    -- progress
    committed: boolean;
    down_write: boolean;
    down_value: Data;
    down_poison: boolean;
    down_cmo: Cmo;
    down_issued: boolean;
    down_tries: 0..2;
    cmo_issued: boolean;
    down_done: boolean;
    pvalue: Data;
    aborted: boolean;
    write_failed: boolean;
    note_dbid: boolean;
    note_data: boolean;
    note_persist: boolean;
  end;

-- STATE

var
  rn: array[Rn] of RnNode;

  sf_present: array[Rn] of boolean;
  sf_owner_valid: boolean;
  sf_owner: Rn;
  sf_imprecise: boolean;
  sf_error_used: boolean;

  slc_valid: boolean;
  slc_dirty: boolean;
  slc_poison: boolean;
  slc_barred: boolean;
  slc_data: Data;

  monitor: array[Rn] of boolean;

  queue: array[QueueIndex] of Rn;
  queue_count: QueueCount;
  credits_out: QueueCount;
  retry_pending: array[Rn] of boolean;
  retry_waited: array[Rn] of GrantCount;
  grant_pointer: Rn;

  txn: Txn;

  binv_busy: boolean;
  binv_snp: array[Rn] of boolean;
  binv_dirty: boolean;
  binv_data: Data;
  binv_placed: boolean;

  evict_busy: boolean;
  evict_data: Data;
  evict_poison: boolean;
  evict_tries: 0..2;

  job: array[JobId] of SnJob;

  mem: Data;
  mem_poison: boolean;

  -- reference values
  last: Data;
  excl_clean: array[Rn] of boolean;

-- HELPERS

function IsRead(op: Op): boolean;
begin
  return op = ReadShared | op = ReadUnique;
end;

function IsCopyBack(op: Op): boolean;
begin
  return op = WriteBackFull | op = WriteCleanFull | op = WriteEvictFull
       | op = WriteEvictOrEvict | op = WriteBackFullCleanShPerSep;
end;

function IsWriteUnique(op: Op): boolean;
begin
  return op = WriteUniqueFull | op = WriteUniquePtl | op = WriteUniqueZero
       | op = WriteUniqueFullCleanSh | op = WriteUniqueFullCleanShPerSep;
end;

function HasCmo(op: Op): boolean;
begin
  return op = WriteUniqueFullCleanSh | op = WriteUniqueFullCleanShPerSep
       | op = WriteBackFullCleanShPerSep;
end;

function HasPersist(op: Op): boolean;
begin
  return op = WriteUniqueFullCleanShPerSep | op = WriteBackFullCleanShPerSep;
end;

function IsFullWrite(op: Op): boolean;
begin
  return op = WriteUniqueFull | op = WriteUniqueFullCleanSh | op = WriteUniqueFullCleanShPerSep;
end;

function CanIssue(r: Rn; op: Op; state: CacheState): boolean;
begin
  if (r = IO_RN) != IsWriteUnique(op) then
    return false;
  endif;
  if !WRITE_FORMS_ALL & IsWriteUnique(op) & op != WriteUniquePtl then
    return false;
  endif;
  if !CACHING_OPS_ALL & r = 0 & op != ReadUnique
     & op != WriteBackFull & op != WriteBackFullCleanShPerSep then
    return false;
  endif;
  if !CACHING_OPS_ALL & r = 1 & op != ReadShared then
    return false;
  endif;
  if !CMO_FORMS & HasCmo(op) then
    return false;
  endif;
  switch op
    case ReadShared: return state = I;
    case ReadUnique, MakeUnique: return state = I | state = SC;
    case CleanUnique: return state = SC;
    case Evict, WriteEvictOrEvict: return state = SC | state = UC;
    case WriteBackFull, WriteCleanFull, WriteBackFullCleanShPerSep: return state = UD;
    case WriteEvictFull: return state = UC;
  else
    return state = I;
  endswitch;
end;

function Outstanding(): 0..RN_COUNT;
var count: 0..RN_COUNT;
begin
  count := 0;
  for s: Rn do
    if rn[s].busy then count := count + 1; endif;
  endfor;
  return count;
end;

-- Silent RN actions happen only while nothing is in flight. A hang then leaves a
-- state with no progress, which the deadlock check reports.
function Quiet(): boolean;
begin
  return Outstanding() = 0 & !txn.busy & !binv_busy & !evict_busy
       & forall s: Rn do !rn[s].tx_ack & rn[s].tx_data = NoData endforall;
end;

function SnoopsDone(): boolean;
begin
  return forall s: Rn do !txn.snp[s] endforall;
end;

function AnyPresent(): boolean;
begin
  return exists s: Rn do sf_present[s] endexists;
end;

function EntriesUsed(): UsedCount;
var used: UsedCount;
begin
  used := queue_count + credits_out;
  if txn.busy then used := used + 1; endif;
  return used;
end;

procedure ClearRnRequest(r: Rn);
begin
  rn[r].busy := false;
  undefine rn[r].op;
  rn[r].excl := false;
  rn[r].exp_ack := false;
  rn[r].retried := false;
  rn[r].credit := false;
  rn[r].got_dbid := false;
  rn[r].dbid_from_sn := false;
  rn[r].dbid_gen := false;
  rn[r].got_comp := false;
  rn[r].got_compcmo := false;
  rn[r].got_persist := false;
  rn[r].sent_data := false;
  rn[r].sent_ack := false;
end;

procedure ClearJob(j: JobId);
begin
  job[j].busy := false;
  undefine job[j].rn;
  job[j].gen := false;
  job[j].write := false;
  job[j].dwt := false;
  undefine job[j].wvalue;
  job[j].wpoison := false;
  job[j].cmo := CmoNone;
  job[j].combined := false;
  job[j].read := ReadNone;
  undefine job[j].grant;
  job[j].dbid_sent := false;
  job[j].data_in := false;
  job[j].cancelled := false;
  undefine job[j].dvalue;
  job[j].write_done := false;
  job[j].write_err := false;
  job[j].cmo_done := false;
  job[j].persist_sent := false;
  job[j].read_done := false;
  undefine job[j].rvalue;
  job[j].rpoison := false;
  job[j].silent := false;
end;

-- The generation only has to differ from direct data still in flight to a dead slot.
procedure StartJob(j: JobId; r: Rn);
begin
  assert !job[j].busy "subordinate slot already busy";
  ClearJob(j);
  job[j].busy := true;
  job[j].rn := r;
  job[j].gen := j = JobTxn
    & exists s: Rn do rn[s].tx_data_to_sn & !rn[s].tx_data_gen endexists;
end;

procedure ClearTxn();
begin
  txn.busy := false;
  undefine txn.rn;
  undefine txn.op;
  txn.excl := false;
  txn.all_snoop := false;
  for s: Rn do txn.snp[s] := false; endfor;
  txn.sdirty := false;
  undefine txn.sdata;
  txn.dwt := false;
  txn.combined_rsp := false;
  txn.combined_down := false;
  txn.observer := false;
  txn.allocate := false;
  undefine txn.persist_src;
  txn.planned := false;
  undefine txn.grant;
  txn.owe_comp := false;
  txn.owe_compcmo := false;
  txn.owe_persist := false;
  txn.snoop_phase_done := false;
  txn.wait_data := false;
  txn.wait_ack := false;
  txn.got_data := false;
  txn.cancelled := false;
  undefine txn.wvalue;
  txn.wvalid := false;
  txn.wdirty := false;
  txn.committed := false;
  txn.down_write := false;
  undefine txn.down_value;
  txn.down_poison := false;
  txn.down_cmo := CmoNone;
  txn.down_issued := false;
  txn.down_tries := 0;
  txn.cmo_issued := false;
  txn.down_done := false;
  undefine txn.pvalue;
  txn.aborted := false;
  txn.write_failed := false;
  txn.note_dbid := false;
  txn.note_data := false;
  txn.note_persist := false;
end;

procedure SendSnoop(s: Rn; kind: Snoop);
begin
  assert rn[s].rx_snoop = SnpNone "second snoop to one RN";
  rn[s].rx_snoop := kind;
  txn.snp[s] := true;
end;

procedure SnoopOthers(r: Rn; kind: Snoop; everyone: boolean);
begin
  for s: Rn do
    if s != r & (everyone | sf_present[s]) then
      SendSnoop(s, kind);
    endif;
  endfor;
end;

procedure ClearSf();
begin
  for s: Rn do sf_present[s] := false; endfor;
  sf_owner_valid := false;
  undefine sf_owner;
end;

procedure ClearOtherMonitors(r: Rn);
begin
  for s: Rn do
    if s != r then monitor[s] := false; endif;
  endfor;
end;

procedure OrderWrite(r: Rn; value: Data);
begin
  last := value;
  for s: Rn do
    if s != r then excl_clean[s] := false; endif;
  endfor;
end;

procedure SlcOverwrite(value: Data; dirty: boolean);
begin
  slc_valid := true;
  slc_dirty := slc_dirty | dirty;
  slc_data := value;
  slc_poison := false;
  slc_barred := false;
end;

procedure SlcInvalidate();
begin
  slc_valid := false;
  slc_dirty := false;
  slc_poison := false;
  slc_barred := false;
  undefine slc_data;
end;

procedure SendComp(r: Rn; state: CacheState; err: boolean);
begin
  assert !rn[r].rx_comp "second Comp";
  rn[r].rx_comp := true;
  rn[r].rx_comp_state := state;
  rn[r].rx_comp_err := err;
end;

procedure SendCompDbid(r: Rn);
begin
  assert !rn[r].rx_compdbid "second CompDBIDResp";
  rn[r].rx_compdbid := true;
end;

procedure SendCompData(r: Rn; state: CacheState; value: Data; err: boolean);
begin
  assert !rn[r].rx_data "second CompData";
  if !err then
    assert value = last "read returns data older than the last ordered write";
  endif;
  rn[r].rx_data := true;
  rn[r].rx_data_state := state;
  rn[r].rx_data_value := value;
  rn[r].rx_data_err := err;
end;

procedure SendPersist(r: Rn; combined: boolean; checked: boolean);
begin
  if checked then
    assert mem = txn.pvalue & !isundefined(txn.pvalue)
      "Persist sent before the data reached the point of persistence";
  endif;
  if combined then
    assert !rn[r].rx_comppersist "second CompPersist";
    rn[r].rx_comppersist := true;
  else
    assert !rn[r].rx_persist "second Persist";
    rn[r].rx_persist := true;
  endif;
end;

procedure SendCompCmo(r: Rn);
begin
  assert !rn[r].rx_compcmo "second CompCMO";
  if txn.observer & !txn.aborted & !txn.write_failed then
    assert mem = txn.pvalue & !isundefined(txn.pvalue)
      "observed CompCMO sent before the data reached memory";
  endif;
  rn[r].rx_compcmo := true;
end;

-- Home's write of a line into the SLC or downstream. The persist and observed
-- CMO flows always write downstream as well, leaving any SLC copy clean.
procedure PlaceData(value: Data; dirty: boolean; may_allocate: boolean; to_memory: boolean);
begin
  if slc_valid | may_allocate then
    SlcOverwrite(value, false);
    slc_dirty := dirty & !to_memory;
  endif;
  if dirty & (to_memory | !slc_valid) then
    txn.down_write := true;
    txn.down_value := value;
    txn.down_poison := false;
  endif;
end;

-- START

startstate
begin
  for r: Rn do
    rn[r].state := I;
    undefine rn[r].data;
    ClearRnRequest(r);
    rn[r].rx_snoop := SnpNone;
    rn[r].rx_dbid := false;
    rn[r].rx_dbid_sn := false;
    rn[r].rx_dbid_gen := false;
    rn[r].rx_comp := false;
    rn[r].rx_compdbid := false;
    undefine rn[r].rx_comp_state;
    rn[r].rx_comp_err := false;
    rn[r].rx_data := false;
    undefine rn[r].rx_data_state;
    undefine rn[r].rx_data_value;
    rn[r].rx_data_err := false;
    rn[r].rx_compcmo := false;
    rn[r].rx_persist := false;
    rn[r].rx_comppersist := false;
    rn[r].rx_retry := false;
    rn[r].rx_pcrd := false;
    rn[r].tx_req := false;
    rn[r].tx_req_credit := false;
    rn[r].tx_data := NoData;
    undefine rn[r].tx_data_value;
    rn[r].tx_data_valid := false;
    rn[r].tx_data_dirty := false;
    rn[r].tx_data_to_sn := false;
    rn[r].tx_data_gen := false;
    rn[r].tx_ack := false;
    rn[r].tx_snpresp := false;
    rn[r].tx_snpresp_dirty := false;
    undefine rn[r].tx_snpresp_value;
    monitor[r] := false;
    excl_clean[r] := false;
    retry_pending[r] := false;
    retry_waited[r] := 0;
    binv_snp[r] := false;
  endfor;
  ClearSf();
  sf_imprecise := false;
  sf_error_used := false;
  SlcInvalidate();
  for q: QueueIndex do undefine queue[q]; endfor;
  queue_count := 0;
  credits_out := 0;
  grant_pointer := 0;
  ClearTxn();
  binv_busy := false;
  binv_dirty := false;
  undefine binv_data;
  binv_placed := false;
  evict_busy := false;
  undefine evict_data;
  evict_poison := false;
  evict_tries := 0;
  for j: JobId do
    job[j].gen := false;
    ClearJob(j);
  endfor;
  mem := 0;
  mem_poison := false;
  last := 0;
endstartstate;

-- REQUEST NODES

ruleset r: Rn; op: Op; excl: boolean; ack: boolean do
  rule "RN issues request"
    !rn[r].busy
    & (excl -> CACHING_OPS_ALL & (op = ReadShared | op = CleanUnique))
    & (ack -> (op = WriteUniqueFull | op = WriteUniquePtl | op = WriteUniqueFullCleanSh
               | op = WriteUniqueFullCleanShPerSep))
    & CanIssue(r, op, rn[r].state)
    & !rn[r].tx_req & rn[r].tx_data = NoData & !rn[r].tx_ack
    & Outstanding() < MAX_OUTSTANDING
  ==>
  begin
    rn[r].busy := true;
    rn[r].op := op;
    rn[r].excl := excl;
    rn[r].exp_ack := ack;
    rn[r].tx_req := true;
    rn[r].tx_req_credit := false;
    if op = Evict then
      rn[r].state := I;
      undefine rn[r].data;
    endif;
  endrule;
endruleset;

ruleset r: Rn; value: Data do
  rule "RN stores to a unique line"
    Quiet() & (rn[r].state = UC | rn[r].state = UD) & rn[r].data != value
  ==>
  begin
    rn[r].state := UD;
    rn[r].data := value;
    OrderWrite(r, value);
  endrule;
endruleset;

ruleset r: Rn do
  rule "RN drops a clean line silently"
    Quiet() & (rn[r].state = SC | rn[r].state = UC)
  ==>
  begin
    rn[r].state := I;
    undefine rn[r].data;
  endrule;
endruleset;

ruleset r: Rn; to_invalid: boolean do
  rule "RN answers snoop"
    rn[r].rx_snoop != SnpNone & !rn[r].tx_snpresp
  ==>
  var kind: Snoop;
  begin
    kind := rn[r].rx_snoop;
    rn[r].rx_snoop := SnpNone;
    rn[r].tx_snpresp := true;
    rn[r].tx_snpresp_dirty := rn[r].state = UD & kind != SnpMakeInvalid;
    if rn[r].tx_snpresp_dirty then
      rn[r].tx_snpresp_value := rn[r].data;
    endif;
    switch kind
      case SnpShared:
        if rn[r].state != I then
          rn[r].state := SC;
        endif;
      case SnpCleanShared:
        if rn[r].state = UD then
          rn[r].state := UC;
        endif;
      else
        rn[r].state := I;
    endswitch;
    if to_invalid & rn[r].state != I then
      rn[r].state := I;
    endif;
    if rn[r].state = I then
      undefine rn[r].data;
    endif;
  endrule;
endruleset;

ruleset r: Rn do
  rule "RN takes RetryAck"
    rn[r].rx_retry
  ==>
  begin
    assert rn[r].busy & !rn[r].retried "unexpected RetryAck";
    rn[r].rx_retry := false;
    rn[r].retried := true;
  endrule;

  rule "RN takes PCrdGrant"
    rn[r].rx_pcrd
  ==>
  begin
    assert rn[r].busy & !rn[r].credit "unexpected PCrdGrant";
    rn[r].rx_pcrd := false;
    rn[r].credit := true;
  endrule;

  rule "RN resends with credit"
    rn[r].retried & rn[r].credit & !rn[r].tx_req
  ==>
  begin
    rn[r].retried := false;
    rn[r].credit := false;
    rn[r].tx_req := true;
    rn[r].tx_req_credit := true;
  endrule;
endruleset;

ruleset r: Rn do
  rule "RN takes CompData"
    rn[r].rx_data & !rn[r].tx_ack
  ==>
  begin
    assert rn[r].busy & IsRead(rn[r].op) "unexpected CompData";
    rn[r].rx_data := false;
    if rn[r].rx_data_err then
      rn[r].state := I;
      undefine rn[r].data;
    else
      assert rn[r].rx_data_value = last "CompData older than the last ordered write";
      rn[r].state := rn[r].rx_data_state;
      rn[r].data := rn[r].rx_data_value;
      if rn[r].excl then
        excl_clean[r] := true;
      endif;
    endif;
    undefine rn[r].rx_data_state;
    undefine rn[r].rx_data_value;
    rn[r].rx_data_err := false;
    rn[r].tx_ack := true;
    ClearRnRequest(r);
  endrule;
endruleset;

ruleset r: Rn; value: Data do
  rule "RN takes Comp"
    rn[r].rx_comp & !rn[r].tx_ack & (value = 0 | (rn[r].busy & rn[r].op = MakeUnique))
  ==>
  var op: Op;
  begin
    assert rn[r].busy "Comp with no request";
    op := rn[r].op;
    assert !rn[r].got_comp "second Comp";
    switch op
      case CleanUnique:
        if rn[r].rx_comp_state = UC & rn[r].state = SC then
          if rn[r].excl then
            assert excl_clean[r] "exclusive store passed after another agent's store";
          endif;
          rn[r].state := UC;
        endif;
        rn[r].tx_ack := true;
        ClearRnRequest(r);
      case MakeUnique:
        rn[r].state := UD;
        rn[r].data := value;
        OrderWrite(r, value);
        rn[r].tx_ack := true;
        ClearRnRequest(r);
      case Evict:
        ClearRnRequest(r);
      case WriteEvictOrEvict:
        rn[r].state := I;
        undefine rn[r].data;
        rn[r].tx_ack := true;
        ClearRnRequest(r);
      else
        assert IsWriteUnique(op) "unexpected Comp";
        rn[r].got_comp := true;
    endswitch;
    rn[r].rx_comp := false;
    undefine rn[r].rx_comp_state;
    rn[r].rx_comp_err := false;
  endrule;
endruleset;

ruleset r: Rn do
  rule "RN takes CompDBIDResp"
    rn[r].rx_compdbid & rn[r].tx_data = NoData
  ==>
  var op: Op;
  begin
    assert rn[r].busy & !rn[r].got_dbid & !rn[r].got_comp "unexpected CompDBIDResp";
    op := rn[r].op;
    rn[r].rx_compdbid := false;
    rn[r].got_dbid := true;
    rn[r].got_comp := true;
    if IsCopyBack(op) then
      rn[r].tx_data := CopyBackData;
      rn[r].tx_data_valid := rn[r].state != I;
      rn[r].tx_data_dirty := rn[r].state = UD;
      rn[r].tx_data_to_sn := false;
      if rn[r].state != I then
        rn[r].tx_data_value := rn[r].data;
      endif;
      rn[r].sent_data := true;
      if op = WriteCleanFull then
        if rn[r].state = UD then
          rn[r].state := UC;
        endif;
      else
        rn[r].state := I;
        undefine rn[r].data;
      endif;
    else
      assert IsWriteUnique(op) "unexpected CompDBIDResp";
    endif;
  endrule;

  rule "RN takes DBIDResp"
    rn[r].rx_dbid
  ==>
  begin
    assert rn[r].busy & IsWriteUnique(rn[r].op) & !rn[r].got_dbid "unexpected DBIDResp";
    rn[r].rx_dbid := false;
    rn[r].got_dbid := true;
    rn[r].dbid_from_sn := rn[r].rx_dbid_sn;
    rn[r].dbid_gen := rn[r].rx_dbid_gen;
    rn[r].rx_dbid_sn := false;
    rn[r].rx_dbid_gen := false;
  endrule;

  rule "RN takes CompCMO"
    rn[r].rx_compcmo
  ==>
  begin
    assert rn[r].busy & HasCmo(rn[r].op) & !rn[r].got_compcmo "unexpected CompCMO";
    rn[r].rx_compcmo := false;
    rn[r].got_compcmo := true;
  endrule;

  rule "RN takes Persist"
    rn[r].rx_persist
  ==>
  begin
    assert rn[r].busy & HasPersist(rn[r].op) & !rn[r].got_persist "unexpected Persist";
    rn[r].rx_persist := false;
    rn[r].got_persist := true;
  endrule;

  rule "RN takes CompPersist"
    rn[r].rx_comppersist
  ==>
  begin
    assert rn[r].busy & HasPersist(rn[r].op) & !rn[r].got_persist & !rn[r].got_compcmo
      "unexpected CompPersist";
    rn[r].rx_comppersist := false;
    rn[r].got_persist := true;
    rn[r].got_compcmo := true;
  endrule;
endruleset;

ruleset r: Rn; value: Data; cancel: boolean do
  rule "RN sends write data"
    rn[r].busy & IsWriteUnique(rn[r].op) & rn[r].op != WriteUniqueZero
    & rn[r].got_dbid & !rn[r].sent_data & rn[r].tx_data = NoData
    & (cancel -> value = 0)
  ==>
  begin
    rn[r].sent_data := true;
    rn[r].tx_data := cancel ? Cancel : NcbData;
    rn[r].tx_data_valid := !cancel;
    rn[r].tx_data_dirty := false;
    if !cancel then
      rn[r].tx_data_value := value;
    endif;
    rn[r].tx_data_to_sn := rn[r].dbid_from_sn;
    rn[r].tx_data_gen := rn[r].dbid_gen;
  endrule;
endruleset;

ruleset r: Rn do
  rule "RN sends CompAck"
    rn[r].busy & IsWriteUnique(rn[r].op) & rn[r].exp_ack & rn[r].got_comp
    & !rn[r].sent_ack & !rn[r].tx_ack
  ==>
  begin
    rn[r].sent_ack := true;
    rn[r].tx_ack := true;
  endrule;

  rule "RN write completes"
    rn[r].busy & (IsWriteUnique(rn[r].op) | IsCopyBack(rn[r].op))
    & rn[r].got_dbid & rn[r].got_comp
    & (rn[r].sent_data | rn[r].op = WriteUniqueZero)
    & (rn[r].exp_ack -> rn[r].sent_ack)
    & (HasCmo(rn[r].op) -> rn[r].got_compcmo)
    & (HasPersist(rn[r].op) -> rn[r].got_persist)
  ==>
  begin
    ClearRnRequest(r);
  endrule;
endruleset;

-- RETRY AND ADMISSION

ruleset r: Rn do
  rule "Home takes request"
    rn[r].tx_req
  ==>
  begin
    rn[r].tx_req := false;
    if rn[r].tx_req_credit then
      assert credits_out > 0 "request with a credit that was never granted";
      credits_out := credits_out - 1;
      queue[queue_count] := r;
      queue_count := queue_count + 1;
    elsif EntriesUsed() < TRACKER_ENTRIES & !exists s: Rn do retry_pending[s] endexists then
      queue[queue_count] := r;
      queue_count := queue_count + 1;
    else
      assert !rn[r].rx_retry "second RetryAck";
      rn[r].rx_retry := true;
      retry_pending[r] := true;
      retry_waited[r] := 0;
    endif;
    rn[r].tx_req_credit := false;
  endrule;
endruleset;

rule "Home grants a credit"
  EntriesUsed() < TRACKER_ENTRIES & exists s: Rn do retry_pending[s] endexists
==>
var g: Rn;
var found: boolean;
begin
  found := false;
  g := grant_pointer;
  while !found do
    if retry_pending[g] then
      found := true;
    else
      g := (g = RN_COUNT-1) ? 0 : g + 1;
    endif;
  endwhile;
  assert !rn[g].rx_pcrd "second PCrdGrant";
  rn[g].rx_pcrd := true;
  retry_pending[g] := false;
  retry_waited[g] := 0;
  credits_out := credits_out + 1;
  for s: Rn do
    if retry_pending[s] then
      assert retry_waited[s] < RN_COUNT - 1 "retried request passed over by a full round of grants";
      retry_waited[s] := retry_waited[s] + 1;
    endif;
  endfor;
  grant_pointer := (g = RN_COUNT-1) ? 0 : g + 1;
endrule;

-- HOME PASS

ruleset dwt: boolean; combined_rsp: boolean; combined_down: boolean; observer: boolean;
        allocate: boolean; persist_src: PersistSource do
  rule "Home pass"
    queue_count > 0 & !txn.busy & !binv_busy & !evict_busy
    & (!HOME_CHOICES_ALL -> !dwt & !combined_rsp & persist_src = PersistHome)
    & (dwt -> IsWriteUnique(rn[queue[0]].op) & rn[queue[0]].op != WriteUniqueZero
              & !(sf_owner_valid & sf_owner != queue[0])
              & !(sf_imprecise & !AnyPresent())
              & !(slc_valid & slc_dirty))
    & (combined_rsp -> IsWriteUnique(rn[queue[0]].op) | rn[queue[0]].op = WriteBackFullCleanShPerSep
                       | rn[queue[0]].op = WriteEvictOrEvict)
    & (combined_down -> dwt & rn[queue[0]].op = WriteUniqueFullCleanSh)
    & (observer -> HasCmo(rn[queue[0]].op))
    & (allocate -> rn[queue[0]].op != Evict & rn[queue[0]].op != CleanUnique
                   & rn[queue[0]].op != MakeUnique & rn[queue[0]].op != WriteUniquePtl)
    & (persist_src != PersistHome -> HasPersist(rn[queue[0]].op))
  ==>
  var r: Rn;
  var op: Op;
  var others: boolean;
  begin
    r := queue[0];
    op := rn[r].op;
    for q: QueueIndex do
      if q + 1 < queue_count then
        queue[q] := queue[q + 1];
      else
        undefine queue[q];
      endif;
    endfor;
    queue_count := queue_count - 1;

    ClearTxn();
    txn.busy := true;
    txn.rn := r;
    txn.op := op;
    txn.excl := rn[r].excl;
    txn.all_snoop := sf_imprecise & !AnyPresent();
    txn.dwt := dwt;
    txn.combined_rsp := combined_rsp;
    txn.combined_down := combined_down;
    txn.observer := observer;
    txn.allocate := allocate;
    if HasPersist(op) then
      txn.persist_src := persist_src;
    endif;

    switch op
      case ReadShared:
        if txn.all_snoop then
          SnoopOthers(r, SnpCleanInvalid, true);
          sf_imprecise := false;
        elsif sf_owner_valid & sf_owner != r then
          SendSnoop(sf_owner, SnpShared);
        endif;
        others := !txn.all_snoop & exists s: Rn do s != r & sf_present[s] endexists;
        txn.grant := others ? SC : UC;
        sf_present[r] := true;
        if others then
          sf_owner_valid := false;
          undefine sf_owner;
        else
          sf_owner_valid := true;
          sf_owner := r;
        endif;
        if rn[r].excl then
          monitor[r] := true;
        endif;
        txn.wait_ack := true;

      case ReadUnique:
        SnoopOthers(r, SnpUnique, txn.all_snoop);
        sf_imprecise := sf_imprecise & !txn.all_snoop;
        ClearSf();
        sf_present[r] := true;
        sf_owner_valid := true;
        sf_owner := r;
        ClearOtherMonitors(r);
        txn.grant := UC;
        txn.wait_ack := true;

      case CleanUnique:
        if rn[r].excl & !monitor[r] then
          -- A failing exclusive store sets its own monitor so that the retried pair can pass.
          monitor[r] := true;
          excl_clean[r] := true;
          SendComp(r, SC, false);
          txn.snoop_phase_done := true;
          txn.committed := true;
        else
          SnoopOthers(r, SnpCleanInvalid, txn.all_snoop);
          sf_imprecise := sf_imprecise & !txn.all_snoop;
          ClearSf();
          sf_present[r] := true;
          sf_owner_valid := true;
          sf_owner := r;
          ClearOtherMonitors(r);
          monitor[r] := false;
          txn.owe_comp := true;
        endif;
        txn.wait_ack := true;

      case MakeUnique:
        SnoopOthers(r, SnpMakeInvalid, txn.all_snoop);
        sf_imprecise := sf_imprecise & !txn.all_snoop;
        ClearSf();
        sf_present[r] := true;
        sf_owner_valid := true;
        sf_owner := r;
        ClearOtherMonitors(r);
        monitor[r] := false;
        txn.owe_comp := true;
        txn.wait_ack := true;

      case Evict:
        sf_present[r] := false;
        if sf_owner_valid & sf_owner = r then
          sf_owner_valid := false;
          undefine sf_owner;
        endif;
        SendComp(r, I, false);
        txn.snoop_phase_done := true;
        txn.committed := true;

      case WriteBackFull, WriteCleanFull, WriteEvictFull, WriteEvictOrEvict,
           WriteBackFullCleanShPerSep:
        txn.planned := sf_owner_valid & sf_owner = r;
        if op = WriteBackFullCleanShPerSep & COPYBACK_CMO_SNOOPS_OWNER then
          if txn.all_snoop then
            SnoopOthers(r, SnpCleanShared, true);
          elsif sf_owner_valid & sf_owner != r then
            SendSnoop(sf_owner, SnpCleanShared);
          endif;
        endif;
        if op != WriteCleanFull then
          sf_present[r] := false;
          if sf_owner_valid & sf_owner = r then
            sf_owner_valid := false;
            undefine sf_owner;
          endif;
        endif;
        if op = WriteEvictOrEvict & combined_rsp then
          -- Comp alone. The requester sends CompAck and no data.
          SendComp(r, I, false);
          txn.wait_ack := true;
          txn.committed := true;
        else
          SendCompDbid(r);
          txn.wait_data := true;
        endif;
        if HasCmo(op) then
          txn.owe_compcmo := true;
          txn.owe_persist := persist_src = PersistHome;
        endif;

      else
        -- WriteUnique forms
        if op = WriteUniquePtl | (IsFullWrite(op) & WRITE_UNIQUE_FULL_SNOOP_CLEAN) then
          SnoopOthers(r, SnpCleanInvalid, txn.all_snoop);
        else
          SnoopOthers(r, SnpMakeInvalid, txn.all_snoop);
        endif;
        sf_imprecise := sf_imprecise & !txn.all_snoop;
        ClearSf();
        for s: Rn do monitor[s] := false; endfor;
        txn.wait_ack := rn[r].exp_ack;
        txn.owe_comp := true;
        if HasCmo(op) then
          txn.owe_compcmo := true;
          txn.owe_persist := HasPersist(op) & persist_src = PersistHome;
        endif;
        if dwt then
          if slc_valid then
            SlcInvalidate();
          endif;
          StartJob(JobTxn, r);
          job[JobTxn].write := true;
          job[JobTxn].dwt := true;
          if op = WriteUniqueFullCleanSh & combined_down then
            job[JobTxn].cmo := CleanShared;
            job[JobTxn].combined := true;
          elsif op = WriteUniqueFullCleanShPerSep & persist_src = PersistSnCombined then
            job[JobTxn].cmo := CleanSharedPersistSep;
            job[JobTxn].combined := true;
          endif;
          txn.down_issued := true;
        elsif combined_rsp then
          txn.wait_data := op != WriteUniqueZero;
        else
          assert !rn[r].rx_dbid "second DBIDResp";
          rn[r].rx_dbid := true;
          rn[r].rx_dbid_sn := false;
          txn.wait_data := op != WriteUniqueZero;
        endif;
    endswitch;
  endrule;
endruleset;

-- HOME EVENTS

ruleset s: Rn do
  rule "Home takes snoop response"
    rn[s].tx_snpresp
  ==>
  begin
    if txn.snp[s] then
      txn.snp[s] := false;
      if rn[s].tx_snpresp_dirty then
        txn.sdirty := true;
        txn.sdata := rn[s].tx_snpresp_value;
      endif;
    else
      assert binv_snp[s] "unexpected snoop response";
      binv_snp[s] := false;
      if rn[s].tx_snpresp_dirty then
        binv_dirty := true;
        binv_data := rn[s].tx_snpresp_value;
      endif;
    endif;
    rn[s].tx_snpresp := false;
    rn[s].tx_snpresp_dirty := false;
    undefine rn[s].tx_snpresp_value;
  endrule;

  rule "Home takes write data"
    rn[s].tx_data != NoData & !rn[s].tx_data_to_sn
  ==>
  begin
    assert txn.busy & txn.rn = s & txn.wait_data "unexpected write data";
    txn.wait_data := false;
    txn.got_data := true;
    txn.cancelled := rn[s].tx_data = Cancel;
    txn.wvalid := rn[s].tx_data_valid;
    txn.wdirty := rn[s].tx_data_dirty;
    if rn[s].tx_data_valid then
      txn.wvalue := rn[s].tx_data_value;
    endif;
    if txn.aborted then
      -- Data requested by Home's own DBIDResp after an abort is taken and dropped.
      txn.wvalid := false;
      txn.cancelled := true;
    elsif txn.cancelled then
      -- Comp may go as soon as WriteDataCancel arrives, and so may an unobserved
      -- non-persist CompCMO.
      if txn.owe_comp & !txn.combined_rsp then
        SendComp(s, I, false);
        txn.owe_comp := false;
      endif;
      if txn.owe_compcmo & !HasPersist(txn.op) & !txn.observer then
        SendCompCmo(s);
        txn.owe_compcmo := false;
      endif;
    endif;
    rn[s].tx_data := NoData;
    undefine rn[s].tx_data_value;
    rn[s].tx_data_valid := false;
    rn[s].tx_data_dirty := false;
    rn[s].tx_data_gen := false;
  endrule;

  rule "Home takes CompAck"
    rn[s].tx_ack
  ==>
  begin
    assert txn.busy & txn.rn = s & txn.wait_ack "unexpected CompAck";
    assert !txn.owe_comp "CompAck ahead of Comp";
    txn.wait_ack := false;
    rn[s].tx_ack := false;
  endrule;
endruleset;

-- Snoops collected: reads pick their source, upgrades complete, writes get Comp.
rule "Home snoops done"
  txn.busy & !txn.snoop_phase_done & SnoopsDone()
==>
var r: Rn;
begin
  r := txn.rn;
  txn.snoop_phase_done := true;
  switch txn.op
    case ReadShared, ReadUnique:
      if txn.sdirty then
        if txn.op = ReadShared then
          PlaceData(txn.sdata, true, txn.allocate, false);
          SendCompData(r, txn.grant, txn.sdata, false);
        else
          SendCompData(r, UD, txn.sdata, false);
        endif;
      elsif slc_valid then
        SendCompData(r, txn.grant, slc_data, slc_poison);
      else
        StartJob(JobTxn, r);
        job[JobTxn].read := txn.allocate ? ReadToHome : ReadDirect;
        job[JobTxn].grant := txn.grant;
        txn.down_issued := true;
      endif;
      txn.committed := true;

    case CleanUnique, MakeUnique:
      if txn.sdirty then
        PlaceData(txn.sdata, true, false, false);
      endif;
      SendComp(r, UC, false);
      txn.owe_comp := false;
      txn.committed := true;

    else
      if IsWriteUnique(txn.op) & !txn.dwt & txn.owe_comp then
        if txn.combined_rsp then
          SendCompDbid(r);
        else
          SendComp(r, I, false);
        endif;
        txn.owe_comp := false;
      endif;
  endswitch;
endrule;

-- Write data merged and placed. The line's value at the point of persistence is fixed here.
rule "Home commits write"
  txn.busy & txn.snoop_phase_done & !txn.committed & !txn.dwt
  & (IsWriteUnique(txn.op) | IsCopyBack(txn.op))
  & (txn.got_data | txn.op = WriteUniqueZero) & !txn.owe_comp
==>
var r: Rn;
var value: Data;
var to_memory: boolean;
var was_poisoned: boolean;
begin
  r := txn.rn;
  to_memory := HasPersist(txn.op) | txn.observer;

  if IsCopyBack(txn.op) then
    if txn.wvalid then
      -- After WriteCleanFull the requester keeps the line and may already have written it again.
      assert txn.wvalue = last | txn.op = WriteCleanFull "CopyBack data is not the latest";
      if txn.wdirty then
        if txn.planned then
          PlaceData(txn.wvalue, true, txn.allocate, to_memory);
        elsif COPYBACK_UNPLANNED_TO_SLC then
          PlaceData(txn.wvalue, true, false, to_memory);
        else
          txn.down_write := true;
          txn.down_value := txn.wvalue;
        endif;
      elsif !slc_valid & txn.allocate then
        SlcOverwrite(txn.wvalue, false);
      endif;
    endif;
    if txn.sdirty then
      PlaceData(txn.sdata, true, false, to_memory);
    endif;

  elsif txn.cancelled then
    -- A cancelled write leaves the line as it was. Dirty snoop data is still kept.
    if txn.sdirty then
      PlaceData(txn.sdata, true, txn.allocate, to_memory);
    endif;

  else
    if txn.op = WriteUniqueZero then
      value := 0;
    else
      value := txn.wvalue;
    endif;
    if txn.op = WriteUniquePtl then
      if txn.sdirty then
        assert txn.sdata = last "partial write merged with stale snoop data";
      elsif slc_valid then
        assert slc_data = last | slc_poison "partial write merged with a stale SLC line";
      else
        assert mem = last "partial write merged with stale memory";
      endif;
    endif;
    OrderWrite(r, value);
    if txn.op = WriteUniquePtl & slc_valid then
      was_poisoned := slc_poison;
      PlaceData(value, true, false, to_memory);
      if was_poisoned then
        slc_poison := true;
        slc_barred := slc_dirty;
        txn.down_poison := txn.down_write;
      endif;
    else
      PlaceData(value, true, txn.allocate & IsFullWrite(txn.op), to_memory);
    endif;
  endif;

  -- Persist and observed CMO: the latest dirty copy anywhere at Home goes downstream.
  if to_memory & !txn.down_write & slc_valid & slc_dirty then
    txn.down_write := true;
    txn.down_value := slc_data;
    txn.down_poison := slc_poison;
    slc_dirty := false;
    slc_barred := false;
  endif;
  txn.pvalue := last;
  txn.committed := true;

  if HasPersist(txn.op) then
    if txn.persist_src = PersistHome then
      txn.down_cmo := CleanSharedPersist;
    else
      txn.down_cmo := CleanSharedPersistSep;
    endif;
  elsif txn.owe_compcmo & txn.observer & !txn.down_write then
    -- Nothing to write, but the observer still needs the CMO from the subordinate.
    txn.down_cmo := CleanShared;
  endif;
  if txn.owe_compcmo & !txn.observer & !HasPersist(txn.op) then
    SendCompCmo(r);
    txn.owe_compcmo := false;
  endif;
endrule;

-- Downstream write, then the CMO alone, or both combined.
rule "Home issues downstream write"
  txn.busy & txn.committed & !txn.down_issued & (txn.down_write | txn.down_cmo != CmoNone)
==>
begin
  StartJob(JobTxn, txn.rn);
  txn.down_issued := true;
  txn.down_tries := 1;
  if txn.down_write then
    job[JobTxn].write := true;
    job[JobTxn].wvalue := txn.down_value;
    job[JobTxn].wpoison := txn.down_poison;
    if txn.down_cmo = CleanSharedPersistSep & txn.persist_src = PersistSnCombined then
      job[JobTxn].cmo := txn.down_cmo;
      job[JobTxn].combined := true;
      txn.cmo_issued := true;
    endif;
  else
    job[JobTxn].cmo := txn.down_cmo;
    txn.cmo_issued := true;
  endif;
endrule;

rule "Home issues CMO after write"
  txn.busy & txn.down_issued & !txn.cmo_issued & txn.down_cmo != CmoNone
  & job[JobTxn].busy & job[JobTxn].write_done & !job[JobTxn].silent
==>
var r: Rn;
begin
  r := txn.rn;
  ClearJob(JobTxn);
  StartJob(JobTxn, r);
  job[JobTxn].cmo := txn.down_cmo;
  txn.cmo_issued := true;
endrule;

-- DWT: the subordinate's Comp closes the write. Home then follows with any CMO.
rule "Home sees DWT complete"
  txn.busy & txn.dwt & !txn.committed & txn.snoop_phase_done
  & ((job[JobTxn].busy & job[JobTxn].write_done) | txn.aborted)
==>
var r: Rn;
begin
  r := txn.rn;
  if txn.aborted then
    -- The write may or may not have reached memory before the subordinate fell
    -- silent. Either is legal once the requester gets an error.
    OrderWrite(r, mem);
  elsif !job[JobTxn].cancelled then
    OrderWrite(r, job[JobTxn].dvalue);
  endif;
  txn.pvalue := last;
  txn.committed := true;
  if txn.owe_comp then
    SendComp(r, I, false);
    txn.owe_comp := false;
  endif;
  if HasPersist(txn.op) & txn.persist_src != PersistSnCombined & !txn.aborted then
    txn.down_cmo := txn.persist_src = PersistHome ? CleanSharedPersist : CleanSharedPersistSep;
  endif;
  if !txn.aborted & job[JobTxn].cmo = CmoNone then
    if txn.down_cmo != CmoNone then
      ClearJob(JobTxn);
      StartJob(JobTxn, r);
      job[JobTxn].cmo := txn.down_cmo;
      txn.cmo_issued := true;
    endif;
  elsif !txn.aborted then
    txn.cmo_issued := true;
  endif;
  if txn.owe_compcmo & !HasPersist(txn.op) & (!txn.observer | job[JobTxn].cmo = CmoNone) then
    SendCompCmo(r);
    txn.owe_compcmo := false;
  endif;
endrule;

rule "Home closes downstream job"
  txn.busy & txn.down_issued & !txn.down_done & job[JobTxn].busy & !job[JobTxn].silent
  & (job[JobTxn].write -> job[JobTxn].write_done)
  & (job[JobTxn].cmo != CmoNone -> job[JobTxn].cmo_done)
  & (job[JobTxn].cmo = CleanSharedPersistSep -> job[JobTxn].persist_sent)
  & (job[JobTxn].read != ReadNone -> job[JobTxn].read_done)
  & (txn.down_cmo != CmoNone -> txn.cmo_issued)
  & (txn.dwt -> txn.committed)
==>
var r: Rn;
begin
  r := txn.rn;
  if job[JobTxn].read = ReadToHome then
    if txn.allocate & !job[JobTxn].rpoison then
      SlcOverwrite(job[JobTxn].rvalue, false);
    endif;
    SendCompData(r, job[JobTxn].grant, job[JobTxn].rvalue, job[JobTxn].rpoison);
  endif;
  if txn.owe_persist then
    SendPersist(r, txn.combined_rsp & txn.owe_compcmo, true);
    if txn.combined_rsp & txn.owe_compcmo then
      txn.owe_compcmo := false;
    endif;
    txn.owe_persist := false;
  endif;
  if txn.owe_compcmo then
    SendCompCmo(r);
    txn.owe_compcmo := false;
  endif;
  txn.down_done := true;
  ClearJob(JobTxn);
endrule;

-- The first failure answers every response still waiting for the write with the
-- error, and the write alone is reissued. Its CMO is not sent again, because the
-- responses the CMO owed have gone.
rule "Home watchdog reissues its downstream write"
  txn.busy & job[JobTxn].busy & job[JobTxn].silent & DOWNSTREAM_WRITE_RETRY
  & job[JobTxn].write & !job[JobTxn].dwt & !job[JobTxn].write_done & txn.down_tries = 1
==>
var r: Rn;
begin
  r := txn.rn;
  txn.write_failed := true;
  if txn.owe_comp then
    SendComp(r, I, true);
    txn.owe_comp := false;
  endif;
  if HasPersist(txn.op) & !txn.owe_persist & txn.persist_src != PersistHome
     & job[JobTxn].cmo = CleanSharedPersistSep & !job[JobTxn].persist_sent then
    SendPersist(r, false, false);
  endif;
  if txn.owe_persist then
    SendPersist(r, false, false);
    txn.owe_persist := false;
  endif;
  if txn.owe_compcmo then
    SendCompCmo(r);
    txn.owe_compcmo := false;
  endif;
  txn.down_cmo := CmoNone;
  txn.cmo_issued := true;
  ClearJob(JobTxn);
  StartJob(JobTxn, r);
  job[JobTxn].write := true;
  job[JobTxn].wvalue := txn.down_value;
  job[JobTxn].wpoison := txn.down_poison;
  txn.down_tries := 2;
endrule;

-- A silent subordinate is aborted by the watchdog. Home sends only what is still owed.
rule "Home watchdog aborts subordinate wait"
  txn.busy & job[JobTxn].busy & job[JobTxn].silent
  & !(DOWNSTREAM_WRITE_RETRY & job[JobTxn].write & !job[JobTxn].dwt
      & !job[JobTxn].write_done & txn.down_tries = 1)
==>
var r: Rn;
begin
  r := txn.rn;
  txn.aborted := true;
  if DOWNSTREAM_WRITE_RETRY & job[JobTxn].write & !job[JobTxn].dwt & !job[JobTxn].write_done then
    -- Home's data would otherwise be lost. Park the line so reads get DERR.
    slc_valid := true;
    slc_dirty := true;
    slc_data := txn.down_value;
    slc_poison := true;
    slc_barred := true;
  endif;
  if job[JobTxn].dwt & (!ABORT_SENDS_ONLY_OWED | !txn.note_dbid) then
    assert !rn[r].rx_dbid "second DBIDResp";
    rn[r].rx_dbid := true;
    rn[r].rx_dbid_sn := false;
    txn.wait_data := true;
  endif;
  if job[JobTxn].read = ReadDirect & (!ABORT_SENDS_ONLY_OWED | !txn.note_data) then
    SendCompData(r, job[JobTxn].grant, 0, true);
  endif;
  if txn.owe_comp then
    SendComp(r, I, true);
    txn.owe_comp := false;
  endif;
  if HasPersist(txn.op) & !txn.owe_persist & txn.persist_src != PersistHome
     & !txn.write_failed & (!ABORT_SENDS_ONLY_OWED | !txn.note_persist) then
    SendPersist(r, false, false);
  endif;
  if txn.owe_persist then
    SendPersist(r, false, false);
    txn.owe_persist := false;
  endif;
  if txn.owe_compcmo then
    SendCompCmo(r);
    txn.owe_compcmo := false;
  endif;
  txn.down_cmo := CmoNone;
  txn.cmo_issued := true;
  txn.down_issued := true;
  txn.down_done := true;
  ClearJob(JobTxn);
endrule;

rule "Home releases entry"
  txn.busy & txn.snoop_phase_done & txn.committed & !txn.owe_comp & !txn.owe_compcmo
  & !txn.owe_persist & !txn.wait_data & !txn.wait_ack & !job[JobTxn].busy
  & (txn.down_write | txn.down_cmo != CmoNone | txn.down_issued -> txn.down_done)
==>
begin
  ClearTxn();
endrule;

-- SUBORDINATE

ruleset j: JobId do
  rule "SN sends DBIDResp to the requester"
    job[j].busy & job[j].dwt & !job[j].dbid_sent & !job[j].silent
  ==>
  var r: Rn;
  begin
    r := job[j].rn;
    assert !rn[r].rx_dbid "second DBIDResp";
    rn[r].rx_dbid := true;
    rn[r].rx_dbid_sn := true;
    rn[r].rx_dbid_gen := job[j].gen;
    job[j].dbid_sent := true;
    if ABORT_SENDS_ONLY_OWED then
      txn.note_dbid := true;
    endif;
  endrule;

  rule "SN completes write"
    job[j].busy & job[j].write & !job[j].write_done & !job[j].silent
    & (job[j].dwt -> job[j].data_in) & j != JobEvict
  ==>
  begin
    if !job[j].dwt then
      mem := job[j].wvalue;
      mem_poison := job[j].wpoison;
    endif;
    job[j].write_done := true;
  endrule;

  rule "SN completes CMO"
    job[j].busy & job[j].cmo != CmoNone & !job[j].cmo_done & !job[j].silent
    & (job[j].write -> job[j].data_in | !job[j].dwt)
    & (job[j].write & !job[j].dwt -> job[j].write_done)
  ==>
  begin
    job[j].cmo_done := true;
  endrule;

  rule "SN sends Persist to the requester"
    job[j].busy & job[j].cmo = CleanSharedPersistSep & !job[j].persist_sent & !job[j].silent
    & (job[j].write -> job[j].write_done)
  ==>
  var r: Rn;
  begin
    r := job[j].rn;
    if job[j].dwt then
      if job[j].cancelled then
        txn.pvalue := last;
      else
        txn.pvalue := job[j].dvalue;
      endif;
    endif;
    SendPersist(r, false, true);
    job[j].persist_sent := true;
    if ABORT_SENDS_ONLY_OWED then
      txn.note_persist := true;
    endif;
  endrule;

  rule "SN reads memory"
    job[j].busy & job[j].read != ReadNone & !job[j].read_done & !job[j].silent
  ==>
  var r: Rn;
  begin
    r := job[j].rn;
    if job[j].read = ReadDirect then
      SendCompData(r, job[j].grant, mem, mem_poison);
      if ABORT_SENDS_ONLY_OWED then
        txn.note_data := true;
      endif;
    else
      job[j].rvalue := mem;
      job[j].rpoison := mem_poison;
    endif;
    job[j].read_done := true;
  endrule;

  rule "SN goes silent"
    job[j].busy & !job[j].silent
    & ((j = JobEvict & VICTIM_FAULTS) | (j = JobTxn & SN_FAULTS))
    & (j = JobEvict | job[j].dwt | job[j].read = ReadDirect | job[j].cmo = CleanSharedPersistSep
       | (j = JobTxn & job[j].write))
  ==>
  begin
    job[j].silent := true;
  endrule;
endruleset;

ruleset r: Rn do
  rule "SN takes direct write data"
    rn[r].tx_data != NoData & rn[r].tx_data_to_sn
  ==>
  begin
    if job[JobTxn].busy & job[JobTxn].dwt & job[JobTxn].rn = r
       & job[JobTxn].gen = rn[r].tx_data_gen & !job[JobTxn].silent then
      assert job[JobTxn].dbid_sent & !job[JobTxn].data_in "direct data before DBIDResp";
      job[JobTxn].data_in := true;
      if rn[r].tx_data = Cancel then
        job[JobTxn].cancelled := true;
      else
        job[JobTxn].dvalue := rn[r].tx_data_value;
        mem := rn[r].tx_data_value;
        mem_poison := false;
      endif;
    endif;
    rn[r].tx_data := NoData;
    undefine rn[r].tx_data_value;
    rn[r].tx_data_valid := false;
    rn[r].tx_data_to_sn := false;
    rn[r].tx_data_gen := false;
  endrule;
endruleset;

ruleset outcome: 0..2 do
  rule "SN answers victim write"
    (VICTIM_FAULTS | outcome = 0) & job[JobEvict].busy & !job[JobEvict].write_done & !job[JobEvict].silent
  ==>
  begin
    -- outcome 0 is a good write, 1 is NDERR with memory untouched, 2 is a lost write
    -- that still reached memory before the subordinate fell silent
    if outcome != 1 then
      mem := job[JobEvict].wvalue;
      mem_poison := job[JobEvict].wpoison;
    endif;
    if outcome = 2 then
      job[JobEvict].silent := true;
    else
      job[JobEvict].write_done := true;
      job[JobEvict].write_err := outcome = 1;
    endif;
  endrule;
endruleset;

-- SNOOP FILTER AND SLC BACKGROUND

rule "SF double-bit error on the line's way"
  SF_EVENTS & !txn.busy & !sf_error_used & AnyPresent()
==>
begin
  ClearSf();
  sf_imprecise := true;
  sf_error_used := true;
endrule;

rule "SF evicts the line to the victim buffer"
  SF_EVENTS & !txn.busy & !binv_busy & AnyPresent()
==>
begin
  binv_busy := true;
  for s: Rn do
    if sf_present[s] then
      assert rn[s].rx_snoop = SnpNone "second snoop to one RN";
      rn[s].rx_snoop := SnpCleanInvalid;
      binv_snp[s] := true;
    endif;
  endfor;
  ClearSf();
endrule;

rule "Victim buffer places dirty data"
  binv_busy & !binv_placed & (forall s: Rn do !binv_snp[s] endforall)
  & (BACKINV_WAITS_EVICTION -> !evict_busy)
==>
begin
  binv_placed := true;
  if binv_dirty then
    if slc_valid then
      SlcOverwrite(binv_data, true);
    else
      StartJob(JobBackInv, 0);
      job[JobBackInv].write := true;
      job[JobBackInv].wvalue := binv_data;
    endif;
  endif;
endrule;

rule "Victim buffer entry leaves"
  binv_busy & binv_placed & (job[JobBackInv].busy -> job[JobBackInv].write_done)
==>
begin
  ClearJob(JobBackInv);
  binv_busy := false;
  binv_dirty := false;
  undefine binv_data;
  binv_placed := false;
endrule;

rule "SLC evicts the line"
  !txn.busy & !evict_busy & slc_valid & !slc_barred
==>
begin
  if slc_dirty then
    evict_busy := true;
    evict_data := slc_data;
    evict_poison := slc_poison;
    evict_tries := 1;
    StartJob(JobEvict, 0);
    job[JobEvict].write := true;
    job[JobEvict].wvalue := slc_data;
    job[JobEvict].wpoison := slc_poison;
  endif;
  SlcInvalidate();
endrule;

rule "Eviction queue sees the victim write end"
  evict_busy & job[JobEvict].busy & (job[JobEvict].write_done | job[JobEvict].silent)
==>
var failed: boolean;
begin
  failed := job[JobEvict].silent | job[JobEvict].write_err;
  ClearJob(JobEvict);
  if !failed then
    evict_busy := false;
  elsif VICTIM_WRITE_RETRY & evict_tries = 1 then
    evict_tries := 2;
    StartJob(JobEvict, 0);
    job[JobEvict].write := true;
    job[JobEvict].wvalue := evict_data;
    job[JobEvict].wpoison := evict_poison;
  elsif VICTIM_WRITE_RETRY then
    -- Second failure: the line goes back into the SLC poisoned and may not be evicted
    -- until a full write replaces it.
    assert !slc_valid "victim line reallocated while its write was pending";
    slc_valid := true;
    slc_dirty := true;
    slc_data := evict_data;
    slc_poison := true;
    slc_barred := true;
    evict_busy := false;
  else
    evict_busy := false;
  endif;
  if !evict_busy then
    undefine evict_data;
    evict_poison := false;
    evict_tries := 0;
  endif;
endrule;

-- INVARIANTS

-- The SF is written at the pass, so a copy being snooped away or written back
-- may already be gone from it.
function Leaving(a: Rn): boolean;
begin
  return txn.snp[a] | binv_snp[a] | (txn.busy & txn.rn = a & IsCopyBack(txn.op));
end;

invariant "at most one unique owner"
  forall a: Rn do forall b: Rn do
    (a != b & (rn[a].state = UC | rn[a].state = UD)) -> rn[b].state = I
  endforall endforall;

invariant "unique owner is the SF owner"
  forall a: Rn do
    (rn[a].state = UC | rn[a].state = UD) ->
      ((sf_owner_valid & sf_owner = a) | sf_imprecise | Leaving(a))
  endforall;

invariant "every cached copy is present in the SF"
  forall a: Rn do
    rn[a].state != I -> (sf_present[a] | sf_imprecise | Leaving(a))
  endforall;

invariant "every cached copy holds the last ordered write"
  forall a: Rn do
    rn[a].state != I -> rn[a].data = last
  endforall;

invariant "idle SLC copy is current unless an RN holds the line dirty"
  (slc_valid & !txn.busy & !binv_busy & !(exists a: Rn do rn[a].state = UD endexists))
    -> slc_data = last;

invariant "idle memory holds the last ordered write"
  (!txn.busy & !binv_busy & !evict_busy & !(slc_valid & slc_dirty)
   & !(exists a: Rn do rn[a].state = UD | rn[a].tx_data = CopyBackData endexists))
    -> (mem = last | mem_poison);

invariant "tracker never over-committed"
  EntriesUsed() <= TRACKER_ENTRIES;
