-- Gate pipeline cycle model

const
  LINES: 4;
  ADDRS: 2;
  JOBS: 2;
  WRITES: 3;
  READS: 2;
  EPOCH_EVENTS: 2;
  -- PROGRESS 0 leaves out the progress check, which alone takes longer than the search
  PROGRESS: 1;

  -- Rule switches. The values here are the rules the gate must follow.
  MATCH_REQUALIFY: 1;
  GUARD_REDUCE: 1;
  B_AFTER_RAM: 1;
  DISCARD_WAITS: 1;

type
  LineIndex: 0..LINES - 1;
  Count: 0..LINES;
  Addr: 0..ADDRS - 1;
  Seq: 0..WRITES;
  Epoch: 0..EPOCH_EVENTS;
  JobIndex: 0..JOBS - 1;
  LineSet: array [LineIndex] of boolean;
  Mode: enum { M_RUN, M_DISCARD };

  Beat: record
    valid: boolean;
    addr: Addr;
    seq: Seq;
    epoch: Epoch;
    drop: boolean;
  end;

  RamWrite: record
    valid: boolean;
    line: LineIndex;
    seq: Seq;
    addr: Addr;
    epoch: Epoch;
  end;

  Read: record
    valid: boolean;
    addr: Addr;
    floor: Seq;
    discards: Epoch;
    care: boolean;
    fabric_data: Seq;
    match: LineSet;
    stale: LineSet;
  end;

  Job: record
    valid: boolean;
    addr: Addr;
    floor: Seq;
    discards: Epoch;
    care: boolean;
    pending: LineSet;
    stale: LineSet;
    merged: boolean;
    merge_data: Seq;
    fabric_data: Seq;
  end;

  DrainOut: record
    valid: boolean;
    line: LineIndex;
    data: Seq;
  end;

  Gate: record
    -- tables
    tag: array [LineIndex] of Addr;
    valid: LineSet;
    ram: array [LineIndex] of Seq;
    head: LineIndex;
    used: Count;
    open: Count;
    issued: Count;
    in_flight: Count;
    returned: Count;
    -- intake pipeline
    intake: Beat;
    ram_write: RamWrite;
    -- read pipeline and jobs
    compare: Read;
    reduce: Read;
    jobs: array [JobIndex] of Job;
    drain_out: DrainOut;
    -- control
    mode: Mode;
    discard_pending: boolean;
    memory: array [Addr] of Seq;
    -- ghosts
    writes: Seq;
    reads: 0..READS;
    events: Epoch;
    epoch: Epoch;
    discards: Epoch;
    write_addr: array [Seq] of Addr;
    write_epoch: array [Seq] of Epoch;
    discarded_at: array [Seq] of Epoch;
    line_epoch: array [LineIndex] of Epoch;
    line_last: array [LineIndex] of Seq;
    line_sent: LineSet;
    acked: array [Addr] of Seq;
    acked_committed: array [Addr] of Seq;
  end;

var
  g: Gate;

function line_at(offset: Count): LineIndex;
begin
  return (g.head + offset) % LINES;
end;

function age(l: LineIndex): Count;
begin
  return (l + LINES - g.head) % LINES;
end;

function is_open(l: LineIndex): boolean;
begin
  return g.valid[l] & age(l) >= g.used - g.open & age(l) < g.used;
end;

function intake_busy(): boolean;
begin
  return (g.intake.valid & !g.intake.drop) | g.ram_write.valid;
end;

function any_job(): boolean;
begin
  for j: JobIndex do
    if g.jobs[j].valid then
      return true;
    end;
  end;
  return false;
end;

function reads_idle(): boolean;
begin
  return !g.compare.valid & !g.reduce.valid & !any_job();
end;

-- A line is guarded while a job still has to read it
function keeps(l: LineIndex): boolean;
begin
  return MATCH_REQUALIFY = 0 | g.valid[l];
end;

function guarded(l: LineIndex): boolean;
begin
  for j: JobIndex do
    if g.jobs[j].valid & g.jobs[j].pending[l] then
      return true;
    end;
  end;
  if GUARD_REDUCE = 1 & g.reduce.valid & g.reduce.match[l] then
    return true;
  end;
  return false;
end;

procedure check_result(care: boolean; addr: Addr; floor: Seq; discards: Epoch; result: Seq);
begin
  -- A read that meets a rollback goes to a core being flushed
  if !care | g.mode = M_DISCARD | g.discard_pending | g.discards != discards then
    return;
  end;
  assert result = 0 | g.write_addr[result] = addr "read returns a write to its own address";
  assert result >= floor "read sees every write answered before its AR";
  if result > 0 then
    if !isundefined(g.discarded_at[result]) then
      assert g.discarded_at[result] > discards "read after a discard sees no discarded write";
    end;
  end;
end;

procedure clear_read(var r: Read);
begin
  r.valid := false;
  undefine r.addr;
  undefine r.floor;
  undefine r.discards;
  undefine r.care;
  undefine r.fabric_data;
  undefine r.match;
  undefine r.stale;
end;

startstate "reset"
  undefine g;
  for l: LineIndex do
    g.valid[l] := false;
    g.line_sent[l] := false;
  end;
  g.head := 0;
  g.used := 0;
  g.open := 0;
  g.issued := 0;
  g.in_flight := 0;
  g.returned := 0;
  g.intake.valid := false;
  g.ram_write.valid := false;
  clear_read(g.compare);
  clear_read(g.reduce);
  for j: JobIndex do
    g.jobs[j].valid := false;
  end;
  g.drain_out.valid := false;
  g.mode := M_RUN;
  g.discard_pending := false;
  for a: Addr do
    g.memory[a] := 0;
    g.acked[a] := 0;
    g.acked_committed[a] := 0;
  end;
  g.writes := 0;
  g.reads := 0;
  g.events := 0;
  g.epoch := 0;
  g.discards := 0;
end;

-- Advance one clock cycle. The control input is 0 for none, 1 for a commit,
-- 2 for gate_discard rising and 3 for gate_discard falling.

-- The core keeps the open epoch below LINES, as the open limit and its reserve do.
ruleset write_in: 0..ADDRS; read_in: 0..ADDRS; w_ready: boolean; b_in: boolean; control: 0..3 do
rule "cycle"
  (write_in = ADDRS
   | (g.writes < WRITES
      & (g.mode = M_DISCARD | g.open + (g.intake.valid ? 1 : 0) < LINES - 1)))
  & (read_in = ADDRS | g.reads < READS)
  & (!b_in | g.in_flight > 0)
  & (control = 0
     | (control = 1 & g.mode = M_RUN & !g.discard_pending & g.events < EPOCH_EVENTS
        & !g.intake.valid & (B_AFTER_RAM = 0 | !g.ram_write.valid) & write_in = ADDRS)
     | (control = 2 & g.mode = M_RUN & g.events < EPOCH_EVENTS)
     | (control = 3 & g.mode = M_DISCARD & !g.discard_pending & reads_idle()
        & !g.intake.valid & !g.ram_write.valid & read_in = ADDRS))
==>
var
  n: Gate;
  bank_busy: array [0..1] of boolean;
  l: LineIndex;
  target: Count;
  found: boolean;
  best: Count;
  intake_stall: boolean;
  reduce_stall: boolean;
  changed: LineSet;
begin
  n := g;
  bank_busy[0] := false;
  bank_busy[1] := false;
  for k: LineIndex do
    changed[k] := false;
  end;

  -- Commit, or discard once the intake pipeline holds no older write
  if control = 1 then
    for k: LineIndex do
      if is_open(k) then
        assert g.line_epoch[k] = g.epoch "commit takes only its own epoch";
      end;
    end;
    n.open := 0;
    n.epoch := g.epoch + 1;
    n.events := g.events + 1;
    n.acked_committed := g.acked;
  end;
  if control = 2 then
    n.mode := M_DISCARD;
    n.discard_pending := true;
    n.epoch := g.epoch + 1;
    n.events := g.events + 1;
  end;
  if control = 3 then
    n.mode := M_RUN;
  end;
  if g.discard_pending & intake_busy() then
    cover "discard waits for an older beat" true;
  end;
  if g.discard_pending & (DISCARD_WAITS = 0 | !intake_busy()) then
    for k: LineIndex do
      if is_open(k) then
        assert g.line_epoch[k] = g.epoch - 1 "discard takes only its own epoch";
        n.valid[k] := false;
        undefine n.tag[k];
        undefine n.ram[k];
        undefine n.line_epoch[k];
        undefine n.line_last[k];
      end;
    end;
    for q: Seq do
      if !isundefined(g.write_epoch[q]) then
        if g.write_epoch[q] = g.epoch - 1 then
          n.discarded_at[q] := g.discards + 1;
        end;
      end;
    end;
    n.used := g.used - g.open;
    n.open := 0;
    n.discard_pending := false;
    n.discards := g.discards + 1;
    n.acked := g.acked_committed;
  end;

  -- Drain the next committed line, bank by line index bit 0
  if g.drain_out.valid & w_ready then
    l := g.drain_out.line;
    n.line_sent[l] := true;
    n.in_flight := g.in_flight + 1;
    n.drain_out.valid := false;
    undefine n.drain_out.line;
    undefine n.drain_out.data;
  end;
  if (!g.drain_out.valid | w_ready) & g.issued < g.used - g.open then
    l := line_at(g.issued);
    assert g.valid[l] "drain reads a valid line";
    assert g.ram[l] = g.line_last[l] "drain reads the line's last beat";
    n.drain_out.valid := true;
    n.drain_out.line := l;
    n.drain_out.data := g.ram[l];
    n.issued := g.issued + 1;
    bank_busy[l % 2] := true;
  end;

  -- Take a fabric B, then free in order unless a read still needs the line.
  -- The fabric writes memory as late as it may, at the B.
  if b_in then
    l := line_at(g.returned);
    n.memory[g.tag[l]] := g.ram[l];
    n.in_flight := n.in_flight - 1;
    n.returned := g.returned + 1;
  end;
  if g.returned > 0 then
    l := g.head;
    if guarded(l) then
      cover "free waits for a read" true;
    end;
    if !guarded(l) then
      assert g.line_sent[l] "a line leaves once before it is freed";
      n.valid[l] := false;
      n.line_sent[l] := false;
      undefine n.tag[l];
      undefine n.ram[l];
      undefine n.line_epoch[l];
      undefine n.line_last[l];
      n.head := (g.head + 1) % LINES;
      n.used := n.used - 1;
      n.issued := n.issued - 1;
      n.returned := n.returned - 1;
      changed[l] := true;
    end;
  end;

  -- Read one line per job, oldest first, from a bank the drain and older jobs leave free
  for j: JobIndex do
    if g.jobs[j].valid then
      found := false;
      best := LINES;
      for k: LineIndex do
        n.jobs[j].pending[k] := g.jobs[j].pending[k] & keeps(k);
        if n.jobs[j].pending[k] & age(k) < best then
          best := age(k);
          l := k;
          found := true;
        end;
      end;
      if found then
        if !bank_busy[l % 2] then
          bank_busy[l % 2] := true;
          assert g.valid[l] & !g.jobs[j].stale[l] "job never reads a freed or reallocated line";
          assert g.tag[l] = g.jobs[j].addr "job reads a line of its own address";
          n.jobs[j].pending[l] := false;
          n.jobs[j].merged := true;
          n.jobs[j].merge_data := g.ram[l];
          found := false;
          for k: LineIndex do
            if n.jobs[j].pending[k] then
              found := true;
            end;
          end;
        end;
      end;
      if found & bank_busy[l % 2] & g.drain_out.valid = false & n.drain_out.valid then
        cover "job waits while the drain reads its bank" true;
      end;
      if !found then
        if n.jobs[j].merged then
          check_result(g.jobs[j].care, g.jobs[j].addr, g.jobs[j].floor, g.jobs[j].discards, n.jobs[j].merge_data);
        else
          check_result(g.jobs[j].care, g.jobs[j].addr, g.jobs[j].floor, g.jobs[j].discards, g.jobs[j].fabric_data);
        end;
        undefine n.jobs[j];
        n.jobs[j].valid := false;
      end;
    end;
  end;

  -- Reduce and encode, then start a job or leave the read to the fabric
  reduce_stall := false;
  if g.reduce.valid then
    found := false;
    for k: LineIndex do
      if g.reduce.match[k] & keeps(k) then
        found := true;
      end;
    end;
    if !found then
      check_result(g.reduce.care, g.reduce.addr, g.reduce.floor, g.reduce.discards, g.reduce.fabric_data);
      clear_read(n.reduce);
    else
      reduce_stall := true;
      for j: JobIndex do
        if reduce_stall & !g.jobs[j].valid & !n.jobs[j].valid then
          reduce_stall := false;
          n.jobs[j].valid := true;
          n.jobs[j].addr := g.reduce.addr;
          n.jobs[j].floor := g.reduce.floor;
          n.jobs[j].discards := g.reduce.discards;
          n.jobs[j].care := g.reduce.care;
          for k: LineIndex do
            n.jobs[j].pending[k] := g.reduce.match[k] & keeps(k);
            n.jobs[j].stale[k] := g.reduce.stale[k];
          end;
          n.jobs[j].merged := false;
          undefine n.jobs[j].merge_data;
          n.jobs[j].fabric_data := g.reduce.fabric_data;
          clear_read(n.reduce);
        end;
      end;
    end;
  end;

  -- Compare every line tag with the AR, registered. The AR leaves for the
  -- fabric in this cycle at the earliest.
  if g.compare.valid & !reduce_stall then
    n.reduce := g.compare;
    n.reduce.fabric_data := g.memory[g.compare.addr];
    for k: LineIndex do
      n.reduce.match[k] := g.valid[k] & g.tag[k] = g.compare.addr;
      n.reduce.stale[k] := false;
    end;
    clear_read(n.compare);
  end;

  -- Take an AR
  if read_in < ADDRS & (!g.compare.valid | !reduce_stall) then
    n.compare.valid := true;
    n.compare.addr := read_in;
    n.compare.floor := g.acked[read_in];
    n.compare.discards := g.discards;
    n.compare.care := n.mode = M_RUN;
    undefine n.compare.stale;
    undefine n.compare.match;
    n.reads := g.reads + 1;
  end;

  -- Write the RAM one stage after the merge decision, then hand over B
  if g.ram_write.valid then
    n.ram[g.ram_write.line] := g.ram_write.seq;
    if B_AFTER_RAM = 1 & g.ram_write.epoch = g.epoch then
      n.acked[g.ram_write.addr] := g.ram_write.seq;
    end;
    n.ram_write.valid := false;
    undefine n.ram_write.line;
    undefine n.ram_write.seq;
    undefine n.ram_write.addr;
    undefine n.ram_write.epoch;
  end;

  -- Merge into the youngest line while open, or allocate
  intake_stall := false;
  if g.intake.valid then
    if g.intake.drop then
      n.intake.valid := false;
      undefine n.intake.addr;
      undefine n.intake.seq;
      undefine n.intake.epoch;
      undefine n.intake.drop;
    else
      target := LINES;
      if g.open > 0 then
        l := line_at(g.used - 1);
        if g.tag[l] = g.intake.addr then
          target := l;
        end;
      end;
      if target = LINES & g.used = LINES then
        intake_stall := true;
      else
        if target = LINES then
          l := line_at(g.used);
          n.valid[l] := true;
          n.tag[l] := g.intake.addr;
          n.line_epoch[l] := g.intake.epoch;
          n.used := n.used + 1;
          n.open := n.open + 1;
          changed[l] := true;
        else
          assert g.line_epoch[l] = g.intake.epoch "merge stays in the beat's epoch";
        end;
        n.line_last[l] := g.intake.seq;
        n.ram_write.valid := true;
        n.ram_write.line := l;
        n.ram_write.seq := g.intake.seq;
        n.ram_write.addr := g.intake.addr;
        n.ram_write.epoch := g.intake.epoch;
        if B_AFTER_RAM = 0 & g.intake.epoch = g.epoch then
          n.acked[g.intake.addr] := g.intake.seq;
        end;
        n.intake.valid := false;
        undefine n.intake.addr;
        undefine n.intake.seq;
        undefine n.intake.epoch;
        undefine n.intake.drop;
      end;
    end;
  end;

  -- Take a W beat
  if write_in < ADDRS & !intake_stall then
    n.writes := g.writes + 1;
    n.write_addr[n.writes] := write_in;
    n.intake.valid := true;
    n.intake.addr := write_in;
    n.intake.seq := n.writes;
    n.intake.epoch := n.epoch;
    n.intake.drop := n.mode = M_DISCARD;
    if n.mode = M_RUN then
      n.write_epoch[n.writes] := n.epoch;
    end;
  end;

  -- Mark a line freed or reallocated this cycle stale for every read that matched it
  if n.reduce.valid then
    for k: LineIndex do
      n.reduce.stale[k] := n.reduce.stale[k] | (n.reduce.match[k] & changed[k]);
    end;
  end;
  for j: JobIndex do
    if n.jobs[j].valid then
      for k: LineIndex do
        n.jobs[j].stale[k] := n.jobs[j].stale[k] | (n.jobs[j].pending[k] & changed[k]);
      end;
    end;
  end;

  g := n;
end;
end;

invariant "pointers in range"
  g.open <= g.used & g.issued <= g.used - g.open & g.returned <= g.issued;

invariant "valid bits are exactly the used lines"
  forall l: LineIndex do g.valid[l] = (age(l) < g.used) end;

invariant "open lines hold only the open epoch"
  forall l: LineIndex do
    is_open(l) -> (g.discard_pending & g.line_epoch[l] + 1 = g.epoch)
                  | (!g.discard_pending & g.line_epoch[l] = g.epoch)
  end;

liveness "pipeline drains"
  PROGRESS = 0
  | !g.intake.valid & !g.ram_write.valid & reads_idle() & !g.drain_out.valid
  & g.used = g.open & g.in_flight = 0 & g.returned = 0;
