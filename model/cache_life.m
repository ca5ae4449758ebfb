-- Version slots and cache lines of one table, from commit to slot reuse.

-- SIZES
const
  NUM_SLOTS  : 2;   -- version slots of the table
  NUM_LINES  : 1;   -- line l sits in set l, one way per set
  NUM_SETS   : 2;
  NUM_SLICES : 1;
  NUM_MSHRS  : 1;   -- per slice
  NUM_JOBS   : 2;   -- job tags
  NUM_PIECES : 1;   -- line pieces of a forward job
  MAX_WRITES : 1;   -- backward writes per line and version
  MAX_OUTPUT : 1;   -- engine output writes per line and version

type
  slot_t  : scalarset(NUM_SLOTS);
  line_t  : 0..NUM_LINES-1;
  set_t   : 0..NUM_SETS-1;
  slice_t : scalarset(NUM_SLICES);
  mshr_t  : scalarset(NUM_MSHRS);
  job_t   : scalarset(NUM_JOBS);
  piece_t : 0..NUM_PIECES-1;
  count_t : 0..NUM_PIECES;
  wgen_t  : 0..MAX_WRITES;
  ogen_t  : 0..MAX_OUTPUT;
  inc_t   : 0..1;              -- incarnation of a slot, flips at reuse
  wrap_t  : 0..2;

  -- Data identity: the incarnation of the version it belongs to, the number
  -- of backward and of output writes it contains and whether its read failed.
  data_t : record
    inc  : inc_t;
    wgen : wgen_t;
    ogen : ogen_t;
    bad  : boolean;
  end;

  mem_t : record
    wgen  : wgen_t;
    ogen  : ogen_t;
    odone : ogen_t;      -- output writes whose job has retired
  end;

  slot_state_t : enum { S_FREE, S_LIVE, S_OLD, S_DEAD };
  slot_rec_t : record
    st    : slot_state_t;
    inc   : inc_t;
    wraps : array [slice_t] of wrap_t;   -- defined while dead
  end;

  line_state_t : enum { L_INV, L_PEND, L_VALID };
  entry_t : record
    st   : line_state_t;
    slot : slot_t;       -- defined unless invalid
    mshr : mshr_t;       -- defined while pending
    data : data_t;       -- defined while valid
  end;

  read_state_t : enum { R_ISSUED, R_SERVED };
  mshr_rec_t : record
    busy : boolean;
    slot : slot_t;
    line : line_t;
    inc  : inc_t;        -- incarnation of the allocating job
    old  : boolean;      -- aged by a backward start or staled by a walk
    rd   : read_state_t;
    data : data_t;       -- defined once served
    err  : boolean;
  end;

  piece_state_t : enum { P_NONE, P_MSHR, P_READ, P_DONE };
  piece_rec_t : record
    st    : piece_state_t;
    slice : slice_t;
    line  : line_t;
    need  : wgen_t;      -- writes in memory at lookup, the least it may see
    mshr  : mshr_t;      -- P_MSHR
    rd    : read_state_t;  -- P_READ, non-allocating read
    data  : data_t;
    err   : boolean;
  end;

  job_state_t : enum { J_IDLE, J_FWD, J_BWD };
  write_state_t : enum { W_NONE, W_INV, W_WRITE, W_DONE };
  job_rec_t : record
    st      : job_state_t;
    slot    : slot_t;
    inc     : inc_t;
    aborted : boolean;
    issued  : count_t;
    barrier : array [line_t] of ogen_t;   -- output writes retired at dispatch
    pieces  : array [piece_t] of piece_rec_t;
    wst     : write_state_t;
    wline   : line_t;
    ack     : array [slice_t] of boolean;
  end;

  -- A memory-output job of another table writes one bag over a line of
  -- this table, as when two tables share memory.
  output_state_t : enum { O_IDLE, O_WRITE, O_WALK };
  output_rec_t : record
    st      : output_state_t;
    slot    : slot_t;    -- the written bytes hold this slot's line
    line    : line_t;
    retired : boolean;
    ack     : array [slice_t] of boolean;
  end;

var
  cur    : slot_t;
  slots  : array [slot_t] of slot_rec_t;
  mem    : array [slot_t] of array [line_t] of mem_t;
  cache  : array [slice_t] of array [set_t] of entry_t;
  mshrs  : array [slice_t] of array [mshr_t] of mshr_rec_t;
  sweep  : array [slice_t] of set_t;
  jobs   : array [job_t] of job_rec_t;
  output : output_rec_t;

-- HELPERS
function bwd_busy(s : slot_t) : boolean;
begin
  return exists j : job_t do jobs[j].st = J_BWD & jobs[j].slot = s end;
end;

function output_over(s : slot_t) : boolean;
begin
  return output.st != O_IDLE & output.slot = s;
end;

function slot_in_use(s : slot_t) : boolean;
begin
  return (exists j : job_t do jobs[j].st != J_IDLE & jobs[j].slot = s end) |
         output_over(s);
end;

-- A slice has yet to walk an output write that has landed.
function walk_owed(p : slice_t; s : slot_t; l : line_t) : boolean;
begin
  return output.st = O_WALK & output.slot = s & output.line = l & !output.ack[p];
end;

function slot_dead(s : slot_t) : boolean;
begin
  return slots[s].st = S_DEAD;
end;

procedure clear_entry(var e : entry_t);
begin
  e.st := L_INV;
  undefine e.slot;
  undefine e.mshr;
  undefine e.data;
end;

procedure clear_mshr(var m : mshr_rec_t);
begin
  undefine m;
  m.busy := false;
end;

procedure clear_piece(var p : piece_rec_t; st : piece_state_t);
begin
  undefine p;
  p.st := st;
end;

procedure clear_job(var j : job_rec_t);
begin
  undefine j;
  j.st := J_IDLE;
end;

procedure clear_output();
begin
  undefine output;
  output.st := O_IDLE;
end;

procedure clear_memory(s : slot_t);
begin
  for l : line_t do
    mem[s][l].wgen := 0;
    mem[s][l].ogen := 0;
    mem[s][l].odone := 0;
  end;
end;

-- Every delivered row piece is checked here.
procedure deliver(j : job_t; l : line_t; d : data_t; err : boolean; need : wgen_t);
begin
  if !err then
    assert !d.bad "errored data delivered without its error";
    assert d.inc = jobs[j].inc "job read a line of another version";
    assert d.wgen >= need "job read data older than a write it must see";
    assert d.ogen >= jobs[j].barrier[l] "job read data older than a retired output write";
  end;
end;

-- STARTSTATE
startstate "reset"
begin
  for s : slot_t do
    cur := s;
    undefine slots[s].wraps;
    slots[s].st := S_FREE;
    slots[s].inc := 0;
    clear_memory(s);
  end;
  slots[cur].st := S_LIVE;
  for p : slice_t do
    sweep[p] := 0;
    for e : set_t do
      clear_entry(cache[p][e]);
    end;
    for m : mshr_t do
      clear_mshr(mshrs[p][m]);
    end;
  end;
  for j : job_t do
    clear_job(jobs[j]);
  end;
  clear_output();
end;

-- COMMIT AND SLOT LIFE
-- A commit pends while a backward job on the table is in flight, and the
-- new version starts in a fresh memory region.
ruleset s : slot_t do
  rule "commit"
    slots[s].st = S_FREE &
    !(exists j : job_t do jobs[j].st = J_BWD end)
  ==>
  begin
    slots[cur].st := S_OLD;
    slots[s].st := S_LIVE;
    slots[s].inc := 1 - slots[s].inc;
    clear_memory(s);
    cur := s;
  end;

  rule "slot dies"
    slots[s].st = S_OLD & !slot_in_use(s)
  ==>
  begin
    slots[s].st := S_DEAD;
    for p : slice_t do
      slots[s].wraps[p] := 0;
    end;
  end;

  rule "slot freed"
    slots[s].st = S_DEAD &
    (forall p : slice_t do slots[s].wraps[p] = 2 end)
  ==>
  begin
    slots[s].st := S_FREE;
    undefine slots[s].wraps;
  end;
end;

-- SWEEP
ruleset p : slice_t do
  rule "sweep step"
    exists s : slot_t do slot_dead(s) end
  ==>
  begin
    alias e : cache[p][sweep[p]] do
      if e.st = L_VALID then
        if slot_dead(e.slot) then
          clear_entry(e);
        end;
      end;
    end;
    if sweep[p] = NUM_SETS - 1 then
      sweep[p] := 0;
      for s : slot_t do
        if slot_dead(s) then
          if slots[s].wraps[p] < 2 then
            slots[s].wraps[p] := slots[s].wraps[p] + 1;
          end;
        end;
      end;
    else
      sweep[p] := sweep[p] + 1;
    end;
  end;
end;

-- DISPATCH, ABORT, RETIRE
ruleset j : job_t do
  rule "dispatch forward"
    jobs[j].st = J_IDLE
  ==>
  begin
    jobs[j].st := J_FWD;
    jobs[j].slot := cur;
    jobs[j].inc := slots[cur].inc;
    jobs[j].aborted := false;
    jobs[j].issued := 0;
    for l : line_t do
      jobs[j].barrier[l] := mem[cur][l].odone;
    end;
    for i : piece_t do
      clear_piece(jobs[j].pieces[i], P_NONE);
    end;
  end;

  -- The start pulse ages every MSHR of the version in every slice.
  -- Software keeps a backward job and an output write over its rows apart.
  rule "dispatch backward"
    jobs[j].st = J_IDLE & !output_over(cur)
  ==>
  begin
    jobs[j].st := J_BWD;
    jobs[j].slot := cur;
    jobs[j].inc := slots[cur].inc;
    jobs[j].aborted := false;
    jobs[j].wst := W_NONE;
    for p : slice_t do
      for m : mshr_t do
        if mshrs[p][m].busy then
          if mshrs[p][m].slot = cur then
            mshrs[p][m].old := true;
          end;
        end;
      end;
    end;
  end;

  rule "abort"
    jobs[j].st != J_IDLE & !jobs[j].aborted
  ==>
  begin
    jobs[j].aborted := true;
  end;

  -- A job retires only when every read it issued has returned.
  rule "retire forward"
    jobs[j].st = J_FWD &
    (jobs[j].aborted | jobs[j].issued = NUM_PIECES) &
    (forall i : piece_t do
       jobs[j].pieces[i].st = P_NONE | jobs[j].pieces[i].st = P_DONE end)
  ==>
  begin
    clear_job(jobs[j]);
  end;

  rule "retire backward"
    jobs[j].st = J_BWD &
    (jobs[j].wst = W_DONE | (jobs[j].aborted & jobs[j].wst = W_NONE))
  ==>
  begin
    clear_job(jobs[j]);
  end;
end;

-- LOOKUP
-- One rule per slice, line and bypass choice. The choice stands for a class
-- mask that permits no way, which the model does not name otherwise.
ruleset j : job_t; p : slice_t; l : line_t; alloc : boolean do
  rule "lookup"
    jobs[j].st = J_FWD & !jobs[j].aborted & jobs[j].issued < NUM_PIECES
  ==>
  var s : slot_t;
      i : piece_t;
      merged : boolean;
  begin
    s := jobs[j].slot;
    i := jobs[j].issued;
    jobs[j].issued := jobs[j].issued + 1;
    alias pc : jobs[j].pieces[i]; e : cache[p][l] do
      pc.slice := p;
      pc.line := l;
      pc.need := mem[s][l].wgen;

      if e.st = L_VALID & e.slot = s then
        -- hit
        deliver(j, l, e.data, false, pc.need);
        clear_piece(pc, P_DONE);
      else
        merged := false;
        if !bwd_busy(s) then
          for m : mshr_t do
            if !merged & mshrs[p][m].busy then
              if mshrs[p][m].slot = s & mshrs[p][m].line = l &
                 !mshrs[p][m].old then
                pc.st := P_MSHR;
                pc.mshr := m;
                merged := true;
              end;
            end;
          end;
        end;

        if !merged then
          if alloc & !bwd_busy(s) & e.st != L_PEND &
             (exists m : mshr_t do !mshrs[p][m].busy end) then
            for m : mshr_t do
              if !merged & !mshrs[p][m].busy then
                mshrs[p][m].busy := true;
                mshrs[p][m].slot := s;
                mshrs[p][m].line := l;
                mshrs[p][m].inc := jobs[j].inc;
                mshrs[p][m].old := false;
                mshrs[p][m].rd := R_ISSUED;
                clear_entry(e);
                e.st := L_PEND;
                e.slot := s;
                e.mshr := m;
                pc.st := P_MSHR;
                pc.mshr := m;
                merged := true;
              end;
            end;
          else
            -- non-allocating read
            pc.st := P_READ;
            pc.rd := R_ISSUED;
          end;
        end;
      end;
    end;
  end;
end;

-- MEMORY
-- A read is served at some point between its issue and its return, and a
-- write may land before or after it.
function memory_data(s : slot_t; l : line_t; inc : inc_t; err : boolean) : data_t;
var d : data_t;
begin
  d.inc := inc;
  d.bad := err;
  if !err & inc = slots[s].inc then
    d.wgen := mem[s][l].wgen;
    d.ogen := mem[s][l].ogen;
  else
    d.wgen := 0;
    d.ogen := 0;
  end;
  return d;
end;

ruleset p : slice_t; m : mshr_t; err : boolean do
  rule "serve fill"
    mshrs[p][m].busy & mshrs[p][m].rd = R_ISSUED
  ==>
  begin
    alias r : mshrs[p][m] do
      r.data := memory_data(r.slot, r.line, r.inc, err);
      r.err := err;
      r.rd := R_SERVED;
    end;
  end;
end;

-- The fill goes to every piece waiting on the MSHR, and installs only when
-- it had no error and its version saw no backward job since it was issued.
ruleset p : slice_t; m : mshr_t do
  rule "fill returns"
    mshrs[p][m].busy & mshrs[p][m].rd = R_SERVED
  ==>
  var l : line_t;
  begin
    l := mshrs[p][m].line;
    alias r : mshrs[p][m]; e : cache[p][l] do
      if e.st != L_PEND then
        error "fill for a line that is not pending";
      elsif e.mshr != m | e.slot != r.slot then
        error "fill for a line pending on another MSHR";
      end;

      for j : job_t do
        if jobs[j].st = J_FWD then
          for i : piece_t do
            alias pc : jobs[j].pieces[i] do
              if pc.st = P_MSHR then
                if pc.slice = p & pc.mshr = m then
                  deliver(j, l, r.data, r.err, pc.need);
                  clear_piece(pc, P_DONE);
                end;
              end;
            end;
          end;
        end;
      end;

      if !r.err & !r.old then
        e.st := L_VALID;
        e.data := r.data;
        undefine e.mshr;
      else
        clear_entry(e);
      end;
      clear_mshr(r);
    end;
  end;
end;

ruleset j : job_t; i : piece_t; err : boolean do
  rule "serve read"
    jobs[j].st = J_FWD & jobs[j].pieces[i].st = P_READ &
    jobs[j].pieces[i].rd = R_ISSUED
  ==>
  begin
    alias pc : jobs[j].pieces[i] do
      pc.data := memory_data(jobs[j].slot, pc.line, jobs[j].inc, err);
      pc.err := err;
      pc.rd := R_SERVED;
    end;
  end;
end;

ruleset j : job_t; i : piece_t do
  rule "read returns"
    jobs[j].st = J_FWD & jobs[j].pieces[i].st = P_READ &
    jobs[j].pieces[i].rd = R_SERVED
  ==>
  begin
    alias pc : jobs[j].pieces[i] do
      deliver(j, pc.line, pc.data, pc.err, pc.need);
      clear_piece(pc, P_DONE);
    end;
  end;
end;

-- BACKWARD WRITE
-- One row per backward job. Its lines are invalidated in every slice
-- before the write is issued.
ruleset j : job_t; l : line_t do
  rule "row admitted"
    jobs[j].st = J_BWD & !jobs[j].aborted & jobs[j].wst = W_NONE &
    mem[jobs[j].slot][l].wgen < MAX_WRITES &
    !(exists k : job_t do
        jobs[k].st = J_BWD & (jobs[k].wst = W_INV | jobs[k].wst = W_WRITE) &
        jobs[k].wline = l end)
  ==>
  begin
    jobs[j].wst := W_INV;
    jobs[j].wline := l;
    for p : slice_t do
      jobs[j].ack[p] := false;
    end;
  end;
end;

ruleset j : job_t; p : slice_t do
  rule "slice invalidates"
    jobs[j].st = J_BWD & jobs[j].wst = W_INV & !jobs[j].ack[p]
  ==>
  begin
    alias e : cache[p][jobs[j].wline] do
      if e.st = L_VALID then
        if e.slot = jobs[j].slot then
          clear_entry(e);
        end;
      end;
    end;
    for m : mshr_t do
      if mshrs[p][m].busy then
        if mshrs[p][m].slot = jobs[j].slot & mshrs[p][m].line = jobs[j].wline then
          mshrs[p][m].old := true;
        end;
      end;
    end;
    jobs[j].ack[p] := true;
  end;
end;

ruleset j : job_t do
  rule "write issued"
    jobs[j].st = J_BWD & jobs[j].wst = W_INV &
    (forall p : slice_t do jobs[j].ack[p] end)
  ==>
  begin
    jobs[j].wst := W_WRITE;
    undefine jobs[j].ack;
  end;

  rule "write lands"
    jobs[j].st = J_BWD & jobs[j].wst = W_WRITE
  ==>
  begin
    mem[jobs[j].slot][jobs[j].wline].wgen := mem[jobs[j].slot][jobs[j].wline].wgen + 1;
    jobs[j].wst := W_DONE;
  end;
end;

-- OUTPUT WRITE
-- The write is one burst, and its landing and its B response are one step.
-- The walk that follows clears the line in every slice and stales every
-- MSHR on it. Versions keep separate memory here, so slot and line name the
-- address, and the writing job's own stamp (of another table) matches no way.
function walked() : boolean;
begin
  return forall p : slice_t do output.ack[p] end;
end;

ruleset s : slot_t; l : line_t do
  rule "output write issued"
    output.st = O_IDLE &
    (slots[s].st = S_LIVE | slots[s].st = S_OLD) &
    mem[s][l].ogen < MAX_OUTPUT & !bwd_busy(s)
  ==>
  begin
    output.st := O_WRITE;
    output.slot := s;
    output.line := l;
    output.retired := false;
    for p : slice_t do
      output.ack[p] := false;
    end;
  end;
end;

rule "output write lands"
  output.st = O_WRITE
==>
begin
  mem[output.slot][output.line].ogen := mem[output.slot][output.line].ogen + 1;
  output.st := O_WALK;
end;

ruleset p : slice_t do
  rule "slice walks output write"
    output.st = O_WALK & !output.ack[p]
  ==>
  begin
    alias e : cache[p][output.line] do
      if e.st = L_VALID then
        if e.slot = output.slot then
          clear_entry(e);
        end;
      end;
    end;
    for m : mshr_t do
      if mshrs[p][m].busy then
        if mshrs[p][m].slot = output.slot & mshrs[p][m].line = output.line then
          mshrs[p][m].old := true;
        end;
      end;
    end;
    output.ack[p] := true;
    if output.retired & walked() then
      clear_output();
    end;
  end;
end;

-- The request is freed at retirement or by the last walk after it, so no
-- state is spent between the two.
rule "output job retires"
  output.st = O_WALK & !output.retired & walked()
==>
begin
  mem[output.slot][output.line].odone := mem[output.slot][output.line].odone + 1;
  output.retired := true;
  if walked() then
    clear_output();
  end;
end;

-- PROPERTIES
invariant "valid line is current and clean"
  forall p : slice_t do forall l : line_t do
    cache[p][l].st = L_VALID ->
      (slots[cache[p][l].slot].st != S_FREE &
       !cache[p][l].data.bad &
       cache[p][l].data.inc = slots[cache[p][l].slot].inc &
       cache[p][l].data.wgen = mem[cache[p][l].slot][l].wgen &
       (cache[p][l].data.ogen = mem[cache[p][l].slot][l].ogen |
        walk_owed(p, cache[p][l].slot, l)))
  end end;

invariant "no line or live fill older than a retired output write"
  (forall p : slice_t do forall l : line_t do
     cache[p][l].st = L_VALID ->
       cache[p][l].data.ogen >= mem[cache[p][l].slot][l].odone
   end end) &
  (forall p : slice_t do forall m : mshr_t do
     (mshrs[p][m].busy & mshrs[p][m].rd = R_SERVED &
      !mshrs[p][m].old & !mshrs[p][m].err) ->
       mshrs[p][m].data.ogen >= mem[mshrs[p][m].slot][mshrs[p][m].line].odone
   end end);

invariant "free slot holds no line, fill or job"
  forall s : slot_t do
    slots[s].st = S_FREE ->
      (!slot_in_use(s) &
       (forall p : slice_t do forall e : set_t do
          cache[p][e].st = L_INV | cache[p][e].slot != s end end) &
       (forall p : slice_t do forall m : mshr_t do
          !mshrs[p][m].busy | mshrs[p][m].slot != s end end))
  end;

invariant "pending line has its MSHR"
  forall p : slice_t do forall l : line_t do
    cache[p][l].st = L_PEND ->
      (mshrs[p][cache[p][l].mshr].busy &
       mshrs[p][cache[p][l].mshr].line = l &
       mshrs[p][cache[p][l].mshr].slot = cache[p][l].slot)
  end end;

invariant "one live slot"
  slots[cur].st = S_LIVE &
  (forall s : slot_t do slots[s].st = S_LIVE -> s = cur end);

liveness "everything drains"
  (forall j : job_t do jobs[j].st = J_IDLE end) & output.st = O_IDLE &
  (forall p : slice_t do forall m : mshr_t do !mshrs[p][m].busy end end) &
  (forall s : slot_t do slots[s].st = S_FREE | slots[s].st = S_LIVE end);
