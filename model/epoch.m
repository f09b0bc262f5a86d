-- Epoch protocol message model

const
  PROG_LEN: 7;
  PROGRAMS: 8;
  ADDRS: 2;
  BYTES: 2;
  IDS: 2;
  NORMAL_FID: 2;
  GATE_LINES: 3;
  OPEN_LIMIT: 2;
  LOG_ENTRIES: 2;
  READ_QUEUE: 3;
  CORE_SLOTS: 3;
  FAULTS: 2;

  -- Cycles. COMPARE_WINDOW is skew + 3 with the skew scaled down to 1.
  COMPARE_WINDOW: 4;
  DISCARD_LATENCY: 1;

  -- Rule switches. The values here are the rules the gate must follow.
  HOLD_CYCLES: 5;
  LATE_STORES: 1;
  IDLE_CHECKPOINT: 1;
  MERGE_OWN_ID: 0;
  DRAIN_CORE_IDS: 0;
  -- LOG_FREE_RULE 1 frees every entry whose R is back, 2 keeps only those taken while drained
  LOG_FREE_RULE: 0;
  REPLAY_WAITS: 0;
  REPLAY_HOLD: 1;

type
  Pc: 0..PROG_LEN;
  OpIndex: 0..PROG_LEN - 1;
  Value: 0..PROG_LEN + 1;
  Addr: 0..ADDRS - 1;
  ByteIndex: 0..BYTES - 1;
  Id: 0..IDS - 1;
  FabricId: 0..NORMAL_FID;
  Kind: enum { K_WRITE, K_READ, K_DEV_WRITE, K_DEV_READ, K_WRONG_PATH, K_EXIT, K_END };
  Op: record
    kind: Kind;
    addr: Addr;
    mask: 1..3;
    id: Id;
  end;
  Bytes: array [ByteIndex] of Value;
  Valid: array [ByteIndex] of boolean;

  Phase: enum { PH_LOCK, PH_CKPT_DRAIN, PH_ROLLBACK, PH_SPLIT };
  GateMode: enum { G_LOCK, G_DISCARD, G_POST_EXIT, G_PASS };
  LineState: enum { L_OPEN, L_COMMITTED, L_ISSUED, L_BACK };
  ReadState: enum { R_SIDE, R_FABRIC, R_DONE };
  StoreState: enum { SB_EMPTY, SB_FULL, SB_SENT };
  Delivery: enum { D_NONE, D_TAKEN, D_WAITING };

  CoreRead: record
    op: OpIndex;
    id: Id;
    kind: Kind;
    orphan: boolean;
    trusted: boolean;
    got: boolean;
    data: Bytes;
  end;

  Line: record
    state: LineState;
    addr: Addr;
    device: boolean;
    fid: FabricId;
    first: OpIndex;
    last: OpIndex;
    valid: Valid;
    data: Bytes;
  end;

  GateRead: record
    state: ReadState;
    op: OpIndex;
    kind: Kind;
    addr: Addr;
    corrupt: boolean;
    merge_valid: Valid;
    merge_data: Bytes;
    data: Bytes;
  end;

  LogEntry: record
    op: OpIndex;
    full: boolean;
    data: Value;
    delivery: Delivery;
  end;

var
  -- program, constant after the start state
  program: 0..PROGRAMS - 1;
  code: array [Pc] of Op;

  -- core pair, seen as the primary
  retire_pc: Pc;
  issue_pc: Pc;
  reads: array [0..CORE_SLOTS - 1] of CoreRead;
  read_count: 0..CORE_SLOTS;
  store_state: StoreState;
  store_op: OpIndex;
  store_corrupt: boolean;
  diverged: boolean;
  faults_left: 0..FAULTS;

  -- sequencer and checkpoint
  phase: Phase;
  checkpoint_pc: Pc;
  retired: boolean;
  exit_pending: boolean;
  flagged: boolean;
  compare_deadline: 0..COMPARE_WINDOW;
  discard_deadline: 0..DISCARD_LATENCY;

  -- gate
  gate_mode: GateMode;
  lines: array [0..GATE_LINES - 1] of Line;
  used: 0..GATE_LINES;
  open: 0..GATE_LINES;
  queue: array [Id] of array [0..READ_QUEUE - 1] of GateRead;
  queued: array [Id] of 0..READ_QUEUE;
  hold: 0..HOLD_CYCLES;
  pass_valid: boolean;
  pass_op: OpIndex;

  -- log
  log: array [0..LOG_ENTRIES - 1] of LogEntry;
  logged: 0..LOG_ENTRIES;
  replay_next: 0..LOG_ENTRIES;
  replay_count: 0..LOG_ENTRIES;

  -- fabric, memory and device
  memory: array [Addr] of Bytes;
  performed_pc: Pc;
  device_writes: 0..PROG_LEN;
  device_pops: 0..PROG_LEN;

-- Program helpers

function has_byte(mask: 1..3; b: ByteIndex): boolean;
begin
  return (b = 0 & (mask = 1 | mask = 3)) | (b = 1 & (mask = 2 | mask = 3));
end;

function is_store(k: Kind): boolean;
begin
  return k = K_WRITE | k = K_DEV_WRITE;
end;

function reference_byte(a: Addr; b: ByteIndex; upto: Pc): Value;
var v: Value;
begin
  v := 0;
  for i: OpIndex do
    if i < upto & code[i].kind = K_WRITE & code[i].addr = a & has_byte(code[i].mask, b) then
      v := i + 1;
    end;
  end;
  return v;
end;

function memory_matches(upto: Pc): boolean;
begin
  for a: Addr do
    for b: ByteIndex do
      if memory[a][b] != reference_byte(a, b, upto) then
        return false;
      end;
    end;
  end;
  return true;
end;

function count_kind(k: Kind; upto: Pc): Pc;
var n: Pc;
begin
  n := 0;
  for i: OpIndex do
    if i < upto & code[i].kind = k then
      n := n + 1;
    end;
  end;
  return n;
end;

function stores_between(low: Pc; high: Pc): boolean;
begin
  for i: OpIndex do
    if i >= low & i < high & is_store(code[i].kind) then
      return true;
    end;
  end;
  return false;
end;

-- Programs

procedure set_op(i: OpIndex; k: Kind; a: Addr; m: 1..3; d: Id);
begin
  code[i].kind := k;
  code[i].addr := a;
  code[i].mask := m;
  code[i].id := d;
end;

procedure load_program(p: 0..PROGRAMS - 1);
begin
  for i: Pc do
    code[i].kind := K_END;
    code[i].addr := 0;
    code[i].mask := 1;
    code[i].id := 0;
  end;

  -- Two IDs write one address, then a forwarded read
  if p = 0 then
    set_op(0, K_WRITE, 0, 1, 0);
    set_op(1, K_WRITE, 0, 3, 1);
    set_op(2, K_WRITE, 0, 2, 0);
    set_op(3, K_READ, 0, 3, 1);
    set_op(4, K_WRITE, 1, 3, 1);
  end;

  -- Data, doorbell, exit, status read, then split-mode traffic
  if p = 1 then
    set_op(0, K_WRITE, 0, 3, 0);
    set_op(1, K_DEV_WRITE, 0, 3, 1);
    set_op(2, K_EXIT, 0, 1, 0);
    set_op(3, K_DEV_READ, 0, 3, 0);
    set_op(4, K_WRITE, 0, 1, 1);
    set_op(5, K_READ, 0, 3, 0);
  end;

  -- Stores fill the gate, held device read, younger miss, second device read
  if p = 2 then
    set_op(0, K_WRITE, 1, 3, 0);
    set_op(1, K_WRITE, 0, 1, 1);
    set_op(2, K_WRITE, 1, 2, 0);
    set_op(3, K_DEV_READ, 0, 3, 1);
    set_op(4, K_READ, 1, 3, 0);
    set_op(5, K_WRITE, 0, 2, 1);
    set_op(6, K_DEV_READ, 0, 3, 0);
  end;

  -- Stores past the open limit, then the core waits for an interrupt
  if p = 3 then
    set_op(0, K_WRITE, 0, 1, 0);
    set_op(1, K_WRITE, 1, 2, 1);
    set_op(2, K_WRITE, 0, 2, 1);
    set_op(3, K_WRITE, 1, 1, 0);
  end;

  -- Device reads fill the log
  if p = 4 then
    set_op(0, K_DEV_READ, 0, 3, 0);
    set_op(1, K_DEV_READ, 0, 3, 1);
    set_op(2, K_DEV_READ, 0, 3, 0);
    set_op(3, K_WRITE, 0, 3, 1);
  end;

  -- Wrong-path load on the device read's ID, device write between stores
  if p = 5 then
    set_op(0, K_WRITE, 0, 3, 1);
    set_op(1, K_WRONG_PATH, 0, 3, 1);
    set_op(2, K_DEV_READ, 0, 3, 1);
    set_op(3, K_READ, 0, 3, 0);
    set_op(4, K_DEV_WRITE, 0, 3, 0);
    set_op(5, K_WRITE, 1, 2, 1);
  end;

  -- Doorbell, younger store in the same epoch, status read in lock
  if p = 6 then
    set_op(0, K_WRITE, 0, 1, 0);
    set_op(1, K_DEV_WRITE, 0, 3, 1);
    set_op(2, K_WRITE, 0, 2, 1);
    set_op(3, K_DEV_READ, 0, 3, 0);
    set_op(4, K_READ, 0, 3, 1);
  end;

  -- Exit request racing stores, device read and writes after the exit
  if p = 7 then
    set_op(0, K_EXIT, 0, 1, 0);
    set_op(1, K_WRITE, 0, 3, 0);
    set_op(2, K_WRITE, 1, 1, 1);
    set_op(3, K_DEV_READ, 0, 3, 1);
    set_op(4, K_WRITE, 1, 2, 0);
    set_op(5, K_READ, 1, 3, 1);
  end;
end;

-- Gate helpers

function side_count(): 0..IDS * READ_QUEUE;
var n: 0..IDS * READ_QUEUE;
begin
  n := 0;
  for d: Id do
    for j: 0..READ_QUEUE - 1 do
      if j < queued[d] & queue[d][j].state = R_SIDE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function replaying(): boolean;
begin
  return replay_next < replay_count;
end;

function open_device(): boolean;
begin
  for j: 0..GATE_LINES - 1 do
    if j < used & lines[j].state = L_OPEN & lines[j].device then
      return true;
    end;
  end;
  return false;
end;

function side_needs_commit(): boolean;
begin
  return side_count() > 0 & gate_mode = G_LOCK & !replaying()
         & (open > 0 | logged = LOG_ENTRIES);
end;

procedure free_lines();
begin
  while used > 0 & lines[0].state = L_BACK do
    for j: 0..GATE_LINES - 2 do
      lines[j] := lines[j + 1];
    end;
    undefine lines[GATE_LINES - 1];
    used := used - 1;
  end;
end;

procedure drop_queue_head(d: Id);
begin
  for j: 0..READ_QUEUE - 2 do
    queue[d][j] := queue[d][j + 1];
  end;
  undefine queue[d][READ_QUEUE - 1];
  queued[d] := queued[d] - 1;
end;

procedure drop_core_read(s: 0..CORE_SLOTS - 1);
begin
  for j: 0..CORE_SLOTS - 2 do
    if j >= s then
      reads[j] := reads[j + 1];
    end;
  end;
  undefine reads[CORE_SLOTS - 1];
  read_count := read_count - 1;
end;

procedure start_compare_window();
begin
  if !flagged & isundefined(compare_deadline) then
    compare_deadline := COMPARE_WINDOW;
  end;
end;

procedure mark_delivery(op: OpIndex);
begin
  for k: 0..LOG_ENTRIES - 1 do
    if k < logged & log[k].op = op then
      if phase = PH_CKPT_DRAIN | phase = PH_ROLLBACK then
        log[k].delivery := D_WAITING;
      else
        log[k].delivery := D_TAKEN;
      end;
    end;
  end;
end;

-- Squash un-retired loads. Those with data are dropped, the rest wait for R.
procedure squash(keep_device: boolean);
var j: 0..CORE_SLOTS;
begin
  j := 0;
  while j < read_count do
    if !reads[j].orphan & !(keep_device & reads[j].kind = K_DEV_READ & reads[j].op = retire_pc) then
      if reads[j].got then
        drop_core_read(j);
      else
        reads[j].orphan := true;
        undefine reads[j].data;
        j := j + 1;
      end;
    else
      j := j + 1;
    end;
  end;
  issue_pc := retire_pc;
  for k: 0..CORE_SLOTS - 1 do
    if k < read_count & !reads[k].orphan then
      issue_pc := retire_pc + 1;
    end;
  end;
end;

procedure start_rollback();
begin
  phase := PH_ROLLBACK;
  gate_mode := G_DISCARD;
  flagged := true;
  undefine compare_deadline;
  undefine discard_deadline;

  -- Discard the open epoch
  for j: 0..GATE_LINES - 1 do
    if j < used & lines[j].state = L_OPEN then
      undefine lines[j];
    end;
  end;
  used := used - open;
  open := 0;

  -- Answer a held device read with zero data
  for d: Id do
    for j: 0..READ_QUEUE - 1 do
      if j < queued[d] & queue[d][j].state = R_SIDE then
        queue[d][j].state := R_DONE;
        undefine queue[d][j].merge_valid;
        undefine queue[d][j].merge_data;
        for b: ByteIndex do
          queue[d][j].data[b] := 0;
        end;
      end;
    end;
  end;
  undefine hold;

  -- Turn every entry of the epoch into a replay entry
  replay_next := 0;
  replay_count := logged;
  for k: 0..LOG_ENTRIES - 1 do
    if k < logged then
      log[k].delivery := D_NONE;
    end;
  end;

  squash(false);
end;

procedure commit_epoch();
var j: 0..LOG_ENTRIES;
begin
  for k: 0..GATE_LINES - 1 do
    if k < used & lines[k].state = L_OPEN then
      lines[k].state := L_COMMITTED;
    end;
  end;
  open := 0;

  -- Free the entries of retired loads. A waiting load retires at release.
  j := 0;
  while j < logged do
    if log[j].delivery = D_TAKEN
       | (LOG_FREE_RULE = 1 & log[j].full)
       | (LOG_FREE_RULE = 2 & log[j].full & log[j].delivery != D_WAITING) then
      for k: 0..LOG_ENTRIES - 2 do
        if k >= j then
          log[k] := log[k + 1];
        end;
      end;
      undefine log[LOG_ENTRIES - 1];
      logged := logged - 1;
    else
      cover "log entry kept across a commit" true;
      if log[j].delivery = D_WAITING then
        log[j].delivery := D_TAKEN;
      end;
      j := j + 1;
    end;
  end;

  replay_next := 0;
  replay_count := 0;
  checkpoint_pc := retire_pc;
  retired := false;
end;

-- Overlay every valid matching line, oldest first
procedure accept_read(op: OpIndex; corrupt: boolean);
var d: Id; n: 0..READ_QUEUE;
begin
  d := code[op].id;
  n := queued[d];
  queue[d][n].op := op;
  queue[d][n].kind := code[op].kind;
  queue[d][n].addr := code[op].addr;
  queue[d][n].corrupt := corrupt;
  undefine queue[d][n].data;
  queued[d] := n + 1;

  if code[op].kind = K_DEV_READ then
    undefine queue[d][n].merge_valid;
    undefine queue[d][n].merge_data;
    if gate_mode = G_PASS then
      queue[d][n].state := R_FABRIC;
    elsif gate_mode = G_DISCARD then
      queue[d][n].state := R_DONE;
      for b: ByteIndex do
        queue[d][n].data[b] := 0;
      end;
    else
      queue[d][n].state := R_SIDE;
      if gate_mode = G_LOCK then
        hold := HOLD_CYCLES;
      end;
    end;
  else
    queue[d][n].state := R_FABRIC;
    for b: ByteIndex do
      queue[d][n].merge_valid[b] := false;
      queue[d][n].merge_data[b] := 0;
    end;
    if gate_mode != G_PASS then
      for j: 0..GATE_LINES - 1 do
        if j < used & !lines[j].device & lines[j].addr = code[op].addr then
          for b: ByteIndex do
            if lines[j].valid[b] then
              queue[d][n].merge_valid[b] := true;
              queue[d][n].merge_data[b] := lines[j].data[b];
            end;
          end;
          if lines[j].state != L_OPEN & gate_mode = G_POST_EXIT then
            cover "read forwarded from a committed line after exit" true;
          end;
        end;
      end;
    end;
  end;
end;

function core_draining(): boolean;
begin
  return phase = PH_CKPT_DRAIN | phase = PH_ROLLBACK;
end;

function core_running(): boolean;
begin
  return phase = PH_LOCK | phase = PH_SPLIT;
end;

function live_reads(): 0..CORE_SLOTS;
var n: 0..CORE_SLOTS;
begin
  n := 0;
  for j: 0..CORE_SLOTS - 1 do
    if j < read_count & !reads[j].orphan then
      n := n + 1;
    end;
  end;
  return n;
end;

function device_read_on(d: Id): boolean;
begin
  for j: 0..CORE_SLOTS - 1 do
    if j < read_count & reads[j].kind = K_DEV_READ & reads[j].id = d then
      return true;
    end;
  end;
  return false;
end;

function core_drained(): boolean;
begin
  for j: 0..CORE_SLOTS - 1 do
    if j < read_count & (reads[j].orphan | reads[j].kind != K_DEV_READ) then
      return false;
    end;
  end;
  return store_state = SB_EMPTY;
end;

function checkpoint_trigger(): boolean;
begin
  return !replaying()
       & ((retired & code[retire_pc].kind != K_END)
          | open >= OPEN_LIMIT
          | open_device()
          | side_needs_commit()
          | logged = LOG_ENTRIES
          | (IDLE_CHECKPOINT = 1 & open > 0 & code[retire_pc].kind = K_END)
          | exit_pending);
end;

function all_done(): boolean;
begin
  return code[retire_pc].kind = K_END & issue_pc = retire_pc & read_count = 0
       & store_state = SB_EMPTY & used = 0 & !pass_valid
       & queued[0] = 0 & queued[1] = 0
       & core_running() & !exit_pending
       & isundefined(compare_deadline) & isundefined(discard_deadline);
end;

-- Start locked with an empty gate, one program each

ruleset p: 0..PROGRAMS - 1 do
  startstate "start"
    program := p;
    load_program(p);
    retire_pc := 0;
    issue_pc := 0;
    undefine reads;
    read_count := 0;
    store_state := SB_EMPTY;
    undefine store_op;
    undefine store_corrupt;
    diverged := false;
    faults_left := FAULTS;
    phase := PH_LOCK;
    checkpoint_pc := 0;
    retired := false;
    exit_pending := false;
    flagged := false;
    undefine compare_deadline;
    undefine discard_deadline;
    gate_mode := G_LOCK;
    undefine lines;
    used := 0;
    open := 0;
    undefine queue;
    for d: Id do
      queued[d] := 0;
    end;
    undefine hold;
    pass_valid := false;
    undefine pass_op;
    undefine log;
    logged := 0;
    replay_next := 0;
    replay_count := 0;
    for a: Addr do
      for b: ByteIndex do
        memory[a][b] := 0;
      end;
    end;
    performed_pc := 0;
    device_writes := 0;
    device_pops := 0;
  end;
end;

-- Retire a store into the store buffer

ruleset corrupt: boolean do
  rule "core store"
    core_running() & issue_pc = retire_pc & store_state = SB_EMPTY
    & is_store(code[retire_pc].kind)
    & (phase = PH_SPLIT | open < OPEN_LIMIT + LATE_STORES)
    & (!corrupt | (phase = PH_LOCK & faults_left > 0))
  ==>
  begin
    store_state := SB_FULL;
    store_op := retire_pc;
    store_corrupt := corrupt;
    if corrupt then
      faults_left := faults_left - 1;
      diverged := true;
    end;
    retire_pc := retire_pc + 1;
    issue_pc := issue_pc + 1;
    retired := true;
  end;
end;

-- Request the exit from software at this point

rule "core exit request"
  core_running() & issue_pc = retire_pc & code[retire_pc].kind = K_EXIT
==>
begin
  if phase = PH_LOCK then
    exit_pending := true;
  end;
  retire_pc := retire_pc + 1;
  issue_pc := issue_pc + 1;
  retired := true;
end;

-- Issue a normal load, at most one ahead of the oldest

rule "core load"
  core_running() & code[issue_pc].kind = K_READ & issue_pc <= retire_pc + 1
  & live_reads() = issue_pc - retire_pc
  & store_state = SB_EMPTY & read_count < CORE_SLOTS
  & !device_read_on(code[issue_pc].id) & queued[code[issue_pc].id] < READ_QUEUE
==>
var n: 0..CORE_SLOTS;
begin
  n := read_count;
  reads[n].op := issue_pc;
  reads[n].id := code[issue_pc].id;
  reads[n].kind := K_READ;
  reads[n].orphan := false;
  reads[n].trusted := !diverged;
  reads[n].got := false;
  undefine reads[n].data;
  read_count := n + 1;
  if side_count() > 0 then
    cover "normal read passes a held device read" true;
  end;
  accept_read(issue_pc, false);
  issue_pc := issue_pc + 1;
end;

-- Issue a wrong-path load, which retires nothing

rule "core wrong-path load"
  core_running() & code[retire_pc].kind = K_WRONG_PATH & issue_pc = retire_pc
  & read_count < CORE_SLOTS & queued[code[retire_pc].id] < READ_QUEUE
  & !device_read_on(code[retire_pc].id)
==>
var n: 0..CORE_SLOTS;
begin
  n := read_count;
  reads[n].op := retire_pc;
  reads[n].id := code[retire_pc].id;
  reads[n].kind := K_WRONG_PATH;
  reads[n].orphan := true;
  reads[n].trusted := false;
  reads[n].got := false;
  undefine reads[n].data;
  read_count := n + 1;
  accept_read(retire_pc, false);
  retire_pc := retire_pc + 1;
  issue_pc := issue_pc + 1;
end;

-- Issue a device read at the head, one at a time

ruleset corrupt: boolean do
  rule "core device read"
    core_running() & code[retire_pc].kind = K_DEV_READ & issue_pc = retire_pc
    & store_state = SB_EMPTY & read_count < CORE_SLOTS
    & !device_read_on(code[retire_pc].id) & queued[code[retire_pc].id] < READ_QUEUE
    & side_count() = 0
    & (!corrupt | (phase = PH_LOCK & faults_left > 0))
  ==>
  var n: 0..CORE_SLOTS;
  begin
    n := read_count;
    reads[n].op := retire_pc;
    reads[n].id := code[retire_pc].id;
    reads[n].kind := K_DEV_READ;
    reads[n].orphan := false;
    reads[n].trusted := !diverged & !corrupt;
    reads[n].got := false;
    undefine reads[n].data;
    read_count := n + 1;
    if corrupt then
      faults_left := faults_left - 1;
      diverged := true;
      start_compare_window();
    end;
    if used = GATE_LINES then
      cover "device read held with a full gate" true;
    end;
    accept_read(retire_pc, corrupt);
    issue_pc := issue_pc + 1;
  end;
end;

-- Inject a fault that shows only in the state

rule "silent fault"
  phase = PH_LOCK & faults_left > 0 & !diverged
==>
begin
  if replaying() then
    cover "fault during replay" true;
  end;
  faults_left := faults_left - 1;
  diverged := true;
end;

-- Retire the oldest load once its data is in

rule "core retire load"
  core_running() & read_count > 0
  & exists j: 0..CORE_SLOTS - 1 do
      j < read_count & !reads[j].orphan & reads[j].op = retire_pc & reads[j].got
    end
==>
begin
  for j: 0..CORE_SLOTS - 1 do
    if j < read_count & !reads[j].orphan & reads[j].op = retire_pc & reads[j].got then
      if reads[j].trusted then
        for b: ByteIndex do
          assert reads[j].data[b] = reference_byte(code[retire_pc].addr, b, retire_pc)
            "load sees the youngest bytes";
        end;
      end;
      drop_core_read(j);
      retire_pc := retire_pc + 1;
      retired := true;
      return;
    end;
  end;
end;

-- Take a write from the store buffer

rule "gate intake"
  store_state = SB_FULL & gate_mode != G_POST_EXIT
==>
var o: Op; target: 0..GATE_LINES; v: Value;
begin
  o := code[store_op];
  if store_corrupt then
    v := PROG_LEN + 1;
    start_compare_window();
  else
    v := store_op + 1;
  end;

  if gate_mode = G_DISCARD then
    store_state := SB_EMPTY;
    undefine store_op;
    undefine store_corrupt;
    return;
  end;

  if gate_mode = G_PASS then
    if pass_valid then
      return;
    end;
    pass_valid := true;
    pass_op := store_op;
    store_state := SB_SENT;
    return;
  end;

  -- Merge only into the youngest line, and only while it is open
  target := GATE_LINES;
  if o.kind = K_WRITE & open > 0 then
    if MERGE_OWN_ID = 1 then
      for j: 0..GATE_LINES - 1 do
        if j < used & lines[j].state = L_OPEN & code[lines[j].last].id = o.id then
          target := j;
        end;
      end;
    else
      target := used - 1;
    end;
  end;
  if target < GATE_LINES then
    if lines[target].device | lines[target].addr != o.addr then
      target := GATE_LINES;
    end;
  end;

  if target < GATE_LINES then
    for b: ByteIndex do
      if has_byte(o.mask, b) then
        lines[target].valid[b] := true;
        lines[target].data[b] := v;
      end;
    end;
    lines[target].last := store_op;
    if code[lines[target].first].id != o.id then
      cover "merge across IDs" true;
    end;
  else
    if used = GATE_LINES then
      return;
    end;
    lines[used].state := L_OPEN;
    lines[used].addr := o.addr;
    lines[used].device := o.kind = K_DEV_WRITE;
    if o.kind = K_DEV_WRITE | DRAIN_CORE_IDS = 1 then
      lines[used].fid := o.id;
    else
      lines[used].fid := NORMAL_FID;
    end;
    lines[used].first := store_op;
    lines[used].last := store_op;
    for b: ByteIndex do
      lines[used].valid[b] := has_byte(o.mask, b);
      if has_byte(o.mask, b) then
        lines[used].data[b] := v;
      else
        lines[used].data[b] := 0;
      end;
    end;
    used := used + 1;
    open := open + 1;
    if used = GATE_LINES & open < GATE_LINES then
      cover "committed lines and a full open epoch share the gate" true;
    end;
  end;

  store_state := SB_EMPTY;
  undefine store_op;
  undefine store_corrupt;
end;

-- Issue the oldest committed line

rule "gate drain issue"
  exists j: 0..GATE_LINES - 1 do j < used & lines[j].state = L_COMMITTED end
==>
var first: 0..GATE_LINES;
begin
  first := GATE_LINES;
  for j: 0..GATE_LINES - 1 do
    if first = GATE_LINES & j < used & lines[j].state = L_COMMITTED then
      first := j;
    end;
  end;

  -- Hold a device line until every older B, and younger lines until its own
  for j: 0..GATE_LINES - 1 do
    if j < first then
      if lines[first].device & lines[j].state != L_BACK then
        cover "device line waits for older B" true;
        return;
      end;
      if lines[j].device & lines[j].state != L_BACK then
        return;
      end;
    end;
  end;
  lines[first].state := L_ISSUED;
end;

-- Complete the oldest issued write of one fabric ID

ruleset f: FabricId do
  rule "fabric write"
    exists j: 0..GATE_LINES - 1 do
      j < used & lines[j].state = L_ISSUED & lines[j].fid = f
    end
  ==>
  var j: 0..GATE_LINES; ln: Line;
  begin
    j := 0;
    while !(lines[j].state = L_ISSUED & lines[j].fid = f) do
      j := j + 1;
    end;
    ln := lines[j];

    assert performed_pc <= ln.first & !stores_between(performed_pc, ln.first)
      "committed writes leave once, in order";
    if ln.device then
      assert device_writes = count_kind(K_DEV_WRITE, ln.first) "device write order";
      assert memory_matches(ln.first) "device write after every older write";
      device_writes := device_writes + 1;
    else
      for b: ByteIndex do
        if ln.valid[b] then
          assert ln.data[b] != PROG_LEN + 1 "no unverified write reaches the fabric";
          memory[ln.addr][b] := ln.data[b];
        end;
      end;
    end;
    performed_pc := ln.last + 1;
    lines[j].state := L_BACK;
    free_lines();
  end;
end;

-- Complete a pass-through write in split mode

rule "fabric pass write"
  pass_valid
==>
var o: Op;
begin
  o := code[pass_op];
  assert performed_pc <= pass_op & !stores_between(performed_pc, pass_op)
    "pass-through writes leave once, in order";
  if o.kind = K_DEV_WRITE then
    assert device_writes = count_kind(K_DEV_WRITE, pass_op) "device write order";
    assert memory_matches(pass_op) "device write after every older write";
    device_writes := device_writes + 1;
  else
    for b: ByteIndex do
      if has_byte(o.mask, b) then
        memory[o.addr][b] := pass_op + 1;
      end;
    end;
  end;
  performed_pc := pass_op + 1;
  pass_valid := false;
  undefine pass_op;
  store_state := SB_EMPTY;
  undefine store_op;
  undefine store_corrupt;
end;

-- Answer the oldest fabric read of an ID

ruleset d: Id do
  rule "fabric read"
    exists j: 0..READ_QUEUE - 1 do j < queued[d] & queue[d][j].state = R_FABRIC end
  ==>
  var j: 0..READ_QUEUE;
  begin
    j := 0;
    while queue[d][j].state != R_FABRIC do
      j := j + 1;
    end;

    if queue[d][j].kind = K_DEV_READ then
      assert !queue[d][j].corrupt "no unverified read reaches the device";
      assert device_pops = count_kind(K_DEV_READ, queue[d][j].op)
        "each device read pops once, in order";
      assert memory_matches(queue[d][j].op)
             & device_writes = count_kind(K_DEV_WRITE, queue[d][j].op)
        "device read after every older write";
      device_pops := device_pops + 1;
      for b: ByteIndex do
        queue[d][j].data[b] := device_pops;
      end;
      for k: 0..LOG_ENTRIES - 1 do
        if k < logged & log[k].op = queue[d][j].op & !log[k].full then
          log[k].full := true;
          log[k].data := device_pops;
        end;
      end;
    else
      for b: ByteIndex do
        if queue[d][j].merge_valid[b] then
          queue[d][j].data[b] := queue[d][j].merge_data[b];
        else
          queue[d][j].data[b] := memory[queue[d][j].addr][b];
        end;
      end;
      undefine queue[d][j].merge_valid;
      undefine queue[d][j].merge_data;
    end;
    queue[d][j].state := R_DONE;
  end;
end;

-- Hand an R to the core, in order per ID

ruleset d: Id do
  rule "gate response"
    queued[d] > 0 & queue[d][0].state = R_DONE
  ==>
  var s: 0..CORE_SLOTS;
  begin
    s := CORE_SLOTS;
    for j: 0..CORE_SLOTS - 1 do
      if s = CORE_SLOTS & j < read_count & reads[j].id = d then
        s := j;
      end;
    end;
    assert s < CORE_SLOTS "R with no outstanding read";
    assert reads[s].op = queue[d][0].op "R out of order for its ID";

    if reads[s].kind = K_DEV_READ then
      mark_delivery(reads[s].op);
    end;

    if reads[s].orphan then
      drop_core_read(s);
    else
      reads[s].got := true;
      reads[s].data := queue[d][0].data;

      -- Retire a device load in the cycle its data arrives unless drained
      if reads[s].kind = K_DEV_READ & core_running() then
        if reads[s].trusted then
          assert reads[s].data[0] = count_kind(K_DEV_READ, retire_pc) + 1
            "device load sees its own FIFO entry";
        end;
        drop_core_read(s);
        retire_pc := retire_pc + 1;
        retired := true;
      end;
    end;
    drop_queue_head(d);
  end;
end;

-- Release the held device read

ruleset d: Id do
  rule "gate side slot"
    queued[d] > 0 & queue[d][queued[d] - 1].state = R_SIDE
    & gate_mode != G_DISCARD
    & (gate_mode != G_LOCK | hold = 0 | (REPLAY_HOLD = 0 & replaying()))
  ==>
  var n: 0..READ_QUEUE - 1;
  begin
    n := queued[d] - 1;

    -- Answer a replayed read without waiting for older writes or log room
    if gate_mode = G_LOCK & replaying() & (REPLAY_WAITS = 0 | (used = 0 & logged < LOG_ENTRIES)) then
      assert !queue[d][n].corrupt & log[replay_next].op = queue[d][n].op
        "replayed read matches the log";
      if !log[replay_next].full then
        return;
      end;
      for b: ByteIndex do
        queue[d][n].data[b] := log[replay_next].data;
      end;
      if n > 0 then
        cover "log answer waits behind an older read of its ID" true;
      end;
      queue[d][n].state := R_DONE;
      replay_next := replay_next + 1;
      undefine hold;
      return;
    end;

    if used > 0 then
      return;
    end;
    if gate_mode = G_LOCK then
      if replaying() | logged = LOG_ENTRIES then
        return;
      end;
      log[logged].op := queue[d][n].op;
      log[logged].full := false;
      undefine log[logged].data;
      log[logged].delivery := D_NONE;
      logged := logged + 1;
      assert !queue[d][n].corrupt "no unverified read reaches the device";
    end;
    queue[d][n].state := R_FABRIC;
    undefine hold;
  end;
end;

-- Turn into a pass-through once empty after exit

rule "gate empty after exit"
  gate_mode = G_POST_EXIT & used = 0
==>
begin
  gate_mode := G_PASS;
end;

-- Flag a mismatch within the comparator window

rule "comparator flag"
  !isundefined(compare_deadline) & !flagged
==>
begin
  if phase = PH_CKPT_DRAIN then
    cover "mismatch flagged during a checkpoint drain" true;
  end;
  flagged := true;
  undefine compare_deadline;
  if DISCARD_LATENCY = 0 then
    start_rollback();
  else
    discard_deadline := DISCARD_LATENCY;
  end;
end;

-- Advance one clock cycle for the timed paths

rule "cycle"
  (!isundefined(compare_deadline) | !isundefined(discard_deadline) | !isundefined(hold))
  & (isundefined(compare_deadline) | compare_deadline > 0)
==>
begin
  if !isundefined(hold) then
    if hold > 0 then
      hold := hold - 1;
    end;
  end;
  if !isundefined(compare_deadline) then
    compare_deadline := compare_deadline - 1;
  end;
  if !isundefined(discard_deadline) then
    if discard_deadline = 1 then
      start_rollback();
    else
      discard_deadline := discard_deadline - 1;
    end;
  end;
end;

-- Start a checkpoint

rule "checkpoint start"
  phase = PH_LOCK & checkpoint_trigger() & isundefined(discard_deadline)
==>
begin
  if open > 0 & open < OPEN_LIMIT & code[retire_pc].kind = K_END
     & !open_device() & !exit_pending then
    cover "idle checkpoint after the last store" true;
  end;
  phase := PH_CKPT_DRAIN;
  squash(true);
end;

-- Compare both states once drained

rule "checkpoint compare"
  phase = PH_CKPT_DRAIN & core_drained() & isundefined(discard_deadline)
  & isundefined(compare_deadline)
==>
begin
  if diverged then
    start_rollback();
    return;
  end;

  commit_epoch();
  flagged := false;

  -- Retire at release a device load whose data came in while drained
  for j: 0..CORE_SLOTS - 1 do
    if j < read_count then
      if reads[j].kind = K_DEV_READ & reads[j].got then
        if reads[j].trusted then
          assert reads[j].data[0] = count_kind(K_DEV_READ, retire_pc) + 1
            "device load sees its own FIFO entry";
        end;
        drop_core_read(j);
        retire_pc := retire_pc + 1;
        retired := true;
      end;
    end;
  end;

  if exit_pending then
    exit_pending := false;
    phase := PH_SPLIT;
    gate_mode := G_POST_EXIT;
    undefine log;
    logged := 0;
    replay_next := 0;
    replay_count := 0;
    undefine hold;
  else
    phase := PH_LOCK;
  end;
end;

-- Restore and release once the core is flushed

rule "rollback release"
  phase = PH_ROLLBACK & read_count = 0 & store_state = SB_EMPTY
==>
begin
  if replay_count > 0 then
    cover "rollback with reads to replay" true;
  end;
  retire_pc := checkpoint_pc;
  issue_pc := checkpoint_pc;
  diverged := false;
  flagged := false;
  retired := false;
  phase := PH_LOCK;
  gate_mode := G_LOCK;
end;

-- Check the final state

rule "finished"
  all_done()
==>
begin
  assert memory_matches(PROG_LEN) "final memory equals the reference";
  assert device_writes = count_kind(K_DEV_WRITE, PROG_LEN) "every device write arrived";
  assert device_pops = count_kind(K_DEV_READ, PROG_LEN) "every device read popped once";
end;

invariant "open epoch fits the gate"
  open <= used & used <= GATE_LINES;

invariant "replay pointer within the log"
  replay_next <= replay_count & replay_count <= logged;

liveness "program completes"
  all_done();
