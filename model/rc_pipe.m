-- The row cache pipeline of one slice, one clock cycle per rule firing.

-- SIZES
const
  NUM_WAYS   : 2;   -- one set
  NUM_LINES  : 2;   -- both lines map to the set
  NUM_SECTS  : 1;   -- one beat per sector
  NUM_MSHRS  : 2;
  NUM_MERGES : 1;
  NUM_HITQ   : 2;
  NUM_ISSQ   : 2;
  NUM_IDS    : 1;
  NUM_ROB    : 2;   -- beats, one per row
  WRITE_LINE : 0;   -- line under memory-output writes

type
  way_t   : 0..NUM_WAYS-1;
  line_t  : 0..NUM_LINES-1;
  sect_t  : 0..NUM_SECTS-1;
  mshr_t  : 0..NUM_MSHRS-1;
  merge_t : 0..NUM_MERGES-1;
  id_t    : 0..NUM_IDS-1;
  rob_t   : 0..NUM_ROB-1;
  robn_t  : 0..NUM_ROB;
  hitn_t  : 0..NUM_HITQ;
  issn_t  : 0..NUM_ISSQ;
  wgen_t  : 0..1;             -- the line content in memory, toggled by a write

  -- What a beat holds: the line and sector it was read from, and which
  -- write of that line.
  data_t : record
    line : line_t;
    sect : sect_t;
    wgen : wgen_t;
  end;

  rob_state_t : enum { B_FREE, B_ALLOC, B_WRITTEN };
  rob_rec_t : record
    st   : rob_state_t;
    line : line_t;
    sect : sect_t;
    acc  : array [wgen_t] of boolean;   -- contents it may return
  end;

  -- Piece in the compare stage, with the tags read in its allocation cycle
  cmp_rec_t : record
    valid   : boolean;
    line    : line_t;
    sect    : sect_t;
    rob     : rob_t;
    tags    : array [way_t] of line_t;
    match_v : boolean;
    match   : mshr_t;
  end;

  hit_rec_t : record
    way  : way_t;
    sect : sect_t;
    rob  : rob_t;
  end;

  iss_rec_t : record
    line   : line_t;
    sect   : sect_t;
    rob    : rob_t;
    mshr_v : boolean;
    mshr   : mshr_t;
  end;

  mshr_state_t : enum { M_FREE, M_FILL, M_DONE };
  mshr_rec_t : record
    st      : mshr_state_t;
    stale   : boolean;
    err     : boolean;
    line    : line_t;
    sect    : sect_t;
    way     : way_t;
    install : boolean;   -- install still to do
  end;

  merge_rec_t : record
    valid : boolean;
    mshr  : mshr_t;
    rob   : rob_t;
  end;

  id_rec_t : record
    busy   : boolean;
    line   : line_t;
    sect   : sect_t;
    rob    : rob_t;
    mshr_v : boolean;
    mshr   : mshr_t;
    data   : data_t;    -- served when the read is issued
  end;

  beat_rec_t : record
    valid  : boolean;
    rob    : rob_t;
    line   : line_t;
    sect   : sect_t;
    mshr_v : boolean;
    mshr   : mshr_t;
    data   : data_t;
    err    : boolean;
  end;

  seq_rec_t : record
    valid : boolean;
    rob   : rob_t;
    data  : data_t;
    err   : boolean;
  end;

  inv_state_t : enum { I_IDLE, I_REQ, I_CMP, I_WRITE };

  -- Walk of an output write: owed after its B response until inv_start,
  -- then T and C of the walked line.
  walk_state_t : enum { W_IDLE, W_OWED, W_T, W_C };

  state_t : record
    -- intake and reorder buffer
    req_v    : boolean;
    req_line : line_t;
    req_sect : sect_t;
    rob      : array [rob_t] of rob_rec_t;
    rob_tail : rob_t;
    rob_head : rob_t;
    rob_used : robn_t;
    -- lookup
    cmp      : cmp_rec_t;
    prev_v   : boolean;      -- MSHR allocated by the piece one cycle ahead
    prev     : mshr_t;
    -- line tags (RAM), line state (flops), data banks
    tag      : array [way_t] of line_t;
    vld      : array [way_t] of array [sect_t] of boolean;
    pend     : array [way_t] of boolean;
    ptr      : way_t;
    bank     : array [way_t] of array [sect_t] of data_t;
    -- queues and tables
    hitq     : array [0..NUM_HITQ-1] of hit_rec_t;
    hitn     : hitn_t;
    issq     : array [0..NUM_ISSQ-1] of iss_rec_t;
    issn     : issn_t;
    mshr     : array [mshr_t] of mshr_rec_t;
    merge    : array [merge_t] of merge_rec_t;
    ids      : array [id_t] of id_rec_t;
    rin      : beat_rec_t;   -- R input register
    rwr      : beat_rec_t;   -- ROB write stage
    seq      : seq_rec_t;    -- beat read from a bank, written next cycle
    -- invalidation and the backward job around it
    inv      : inv_state_t;
    inv_line : line_t;
    inv_tags : array [way_t] of line_t;
    bwd_busy : boolean;
    -- output write of WRITE_LINE and its walk
    walk     : walk_state_t;
    again    : boolean;      -- a write landed after the walk started
    mem      : array [line_t] of wgen_t;
  end;

var
  S : state_t;

-- HELPERS
procedure clear_beat(var b : beat_rec_t);
begin
  undefine b;
  b.valid := false;
end;

procedure clear_cmp(var c : cmp_rec_t);
begin
  undefine c;
  c.valid := false;
end;

procedure clear_mshr(var m : mshr_rec_t);
begin
  undefine m;
  m.st := M_FREE;
end;

procedure clear_merge(var e : merge_rec_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_id(var i : id_rec_t);
begin
  undefine i;
  i.busy := false;
end;

procedure clear_seq(var q : seq_rec_t);
begin
  undefine q;
  q.valid := false;
end;

procedure clear_rob(var r : rob_rec_t);
begin
  undefine r;
  r.st := B_FREE;
end;

-- Every ROB write goes through here: one write per beat, to the beat of
-- its own piece, with data the piece may see.
procedure rob_write(var N : state_t; slot : rob_t; d : data_t; err : boolean);
begin
  assert N.rob[slot].st = B_ALLOC "ROB beat written twice or not allocated";
  if !err then
    assert d.line = N.rob[slot].line & d.sect = N.rob[slot].sect
      "ROB beat written with another piece's data";
    assert N.rob[slot].acc[d.wgen] "ROB beat written with stale data";
  end;
  undefine N.rob[slot];
  N.rob[slot].st := B_WRITTEN;
end;

function merges_of(m : mshr_t) : boolean;
begin
  return exists e : merge_t do S.merge[e].valid & S.merge[e].mshr = m end;
end;

function named_by_hit(w : way_t) : boolean;
begin
  return exists i : 0..NUM_HITQ-1 do i < S.hitn & S.hitq[i].way = w end;
end;

function live_mshr(m : mshr_t) : boolean;
begin
  return S.mshr[m].st = M_FILL & !S.mshr[m].stale;
end;

-- An output write of the line has landed and its walk has not finished.
function walk_owed(l : line_t) : boolean;
begin
  return S.walk != W_IDLE & l = WRITE_LINE;
end;

-- The data that an MSHR installs or will install is current, where it has
-- been read already.
function fill_current(m : mshr_t) : boolean;
begin
  alias e : S.mshr[m] do
    if e.st = M_FILL & !e.stale then
      return
        (forall i : id_t do
           (S.ids[i].busy & S.ids[i].mshr_v & S.ids[i].mshr = m) ->
             S.ids[i].data.wgen = S.mem[e.line] end) &
        ((S.rin.valid & S.rin.mshr_v & S.rin.mshr = m & !S.rin.err) ->
           S.rin.data.wgen = S.mem[e.line]) &
        ((S.rwr.valid & S.rwr.mshr_v & S.rwr.mshr = m & !S.rwr.err) ->
           S.rwr.data.wgen = S.mem[e.line]);
    elsif e.st = M_DONE & e.install then
      return S.bank[e.way][e.sect].wgen = S.mem[e.line];
    end;
    return true;
  end;
end;

-- The piece at the intake takes the tag port and ROB space in this cycle.
function alloc_now() : boolean;
var need : 1..2;
begin
  need := 1;
  if S.cmp.valid then
    need := 2;
  end;
  return S.inv != I_REQ & S.walk != W_T & S.req_v & S.rob_used < NUM_ROB &
         NUM_HITQ - S.hitn >= need & NUM_ISSQ - S.issn >= need;
end;

-- STARTSTATE
startstate "reset"
begin
  undefine S;
  S.req_v := false;
  for r : rob_t do
    clear_rob(S.rob[r]);
  end;
  S.rob_tail := 0;
  S.rob_head := 0;
  S.rob_used := 0;
  clear_cmp(S.cmp);
  S.prev_v := false;
  for w : way_t do
    S.tag[w] := 0;
    S.pend[w] := false;
    for s : sect_t do
      S.vld[w][s] := false;
    end;
  end;
  S.ptr := 0;
  S.hitn := 0;
  S.issn := 0;
  for m : mshr_t do
    clear_mshr(S.mshr[m]);
  end;
  for e : merge_t do
    clear_merge(S.merge[e]);
  end;
  for i : id_t do
    clear_id(S.ids[i]);
  end;
  clear_beat(S.rin);
  clear_beat(S.rwr);
  clear_seq(S.seq);
  S.inv := I_IDLE;
  S.bwd_busy := false;
  S.walk := W_IDLE;
  S.again := false;
  for l : line_t do
    S.mem[l] := 0;
  end;
end;

-- CLOCK
-- piece: 0 none, else a one-beat piece of line (piece-1) / 2, sector
-- (piece-1) % 2 offered at the intake. ret: 0 none, else the read whose R
-- beat is handed over, with an error when err (fills only, because an error
-- on a non-allocating read only reaches its own ROB beat). ctl: 0 none, 1
-- starts a backward job that invalidates line 0, 2 lands its write, 3 lands
-- an output write of line 0 with its B response, 4 is the inv_start cycle
-- of its walk. Line 1 is the same by symmetry. A backward job and an output
-- write are not in flight together, and a second output write lands only
-- after the walk of the first has started.
ruleset piece : 0..NUM_LINES*NUM_SECTS; ret : 0..NUM_IDS; err : boolean;
        ctl : 0..4 do
rule "cycle"
  (err -> ret > 0) &
  (ret > 0 -> (S.ids[ret-1].busy & (err -> S.ids[ret-1].mshr_v))) &
  (piece > 0 -> (!S.req_v | alloc_now())) &
  (ctl = 1 -> S.inv = I_IDLE & S.walk = W_IDLE) &
  (ctl = 2 -> S.inv = I_WRITE) &
  (ctl = 3 -> !S.bwd_busy & !S.again & S.walk != W_OWED) &
  (ctl = 4 -> S.walk = W_OWED)
==>
var N : state_t;
    port_inv, port_alloc, port_inst : boolean;
    inst : mshr_t;
    hit, merged, missed, found, present, seq_busy, seq_take_c : boolean;
    hway, vway, pway : way_t;
    mm, fm : mshr_t;
    fe : merge_t;
    w : way_t;
    c_hitq : boolean;
    bwd_start : boolean;
    k : 0..NUM_ISSQ;
    stale_line : boolean;
    wl : line_t;
begin
  N := S;
  bwd_start := ctl = 1;

  -- BACKWARD JOB AND WRITE
  if bwd_start then
    N.bwd_busy := true;
    N.inv := I_REQ;
    N.inv_line := 0;
  end;
  if ctl = 2 then
    N.mem[S.inv_line] := 1 - S.mem[S.inv_line];
    N.bwd_busy := false;
    N.inv := I_IDLE;
    undefine N.inv_line;
  end;

  -- OUTPUT WRITE
  -- A write that lands after its walk has started needs a walk of its own.
  if ctl = 3 then
    N.mem[WRITE_LINE] := 1 - S.mem[WRITE_LINE];
    if S.walk = W_IDLE then
      N.walk := W_OWED;
    else
      N.again := true;
    end;
  end;

  -- TAG PORT
  -- invalidation first, then the piece at allocation, then an install. No
  -- install is taken in the cycle a walk starts.
  port_inv := S.inv = I_REQ | S.walk = W_T;
  port_alloc := alloc_now();
  port_inst := false;
  if !port_inv & !port_alloc & ctl != 4 then
    for m : mshr_t do
      if !port_inst & S.mshr[m].st = M_DONE then
        if S.mshr[m].install & !S.mshr[m].stale then
          port_inst := true;
          inst := m;
        end;
      end;
    end;
  end;

  -- INVALIDATION
  if S.inv = I_REQ then
    N.inv := I_CMP;
    N.inv_tags := S.tag;
    for m : mshr_t do
      if S.mshr[m].st != M_FREE then
        N.mshr[m].stale := true;
      end;
    end;
  end;
  if S.inv = I_CMP then
    for w2 : way_t do
      if S.inv_tags[w2] = S.inv_line then
        for s : sect_t do
          N.vld[w2][s] := false;
        end;
      end;
    end;
    N.inv := I_WRITE;
    undefine N.inv_tags;
  end;
  if bwd_start then
    for m : mshr_t do
      if S.mshr[m].st != M_FREE then
        N.mshr[m].stale := true;
      end;
    end;
  end;

  -- WRITE WALK
  -- The walk clears every way whose tag it read in T, pending or not.
  if ctl = 4 then
    N.walk := W_T;
  end;
  if S.walk = W_T then
    N.walk := W_C;
    N.inv_tags := S.tag;
  end;
  if S.walk = W_C then
    for w2 : way_t do
      if S.inv_tags[w2] = WRITE_LINE then
        for s : sect_t do
          N.vld[w2][s] := false;
        end;
      end;
    end;
    if N.again then
      N.walk := W_OWED;
    else
      N.walk := W_IDLE;
    end;
    N.again := false;
    undefine N.inv_tags;
  end;
  stale_line := S.walk = W_T;
  if stale_line then
    for m : mshr_t do
      if S.mshr[m].st != M_FREE & S.mshr[m].line = WRITE_LINE then
        N.mshr[m].stale := true;
      end;
    end;
  end;

  -- ALLOCATION AND TAG READ
  clear_cmp(N.cmp);
  if port_alloc then
    N.req_v := false;
    undefine N.req_line;
    undefine N.req_sect;
    alias r : N.rob[S.rob_tail] do
      r.st := B_ALLOC;
      r.line := S.req_line;
      r.sect := S.req_sect;
      r.acc[0] := false;
      r.acc[1] := false;
      r.acc[S.mem[S.req_line]] := true;
      if walk_owed(S.req_line) then
        r.acc[1 - S.mem[S.req_line]] := true;
      end;
    end;
    N.rob_tail := (S.rob_tail + 1) % NUM_ROB;
    N.rob_used := N.rob_used + 1;
    N.cmp.valid := true;
    N.cmp.line := S.req_line;
    N.cmp.sect := S.req_sect;
    N.cmp.rob := S.rob_tail;
    N.cmp.tags := S.tag;
    N.cmp.match_v := false;
    for m : mshr_t do
      if !N.cmp.match_v & live_mshr(m) then
        if S.mshr[m].line = S.req_line then
          N.cmp.match_v := true;
          N.cmp.match := m;
        end;
      end;
    end;
    if !N.cmp.match_v then
      undefine N.cmp.match;
    end;
  end;

  -- A piece allocated before a write lands may see either content, and so
  -- may one allocated before the walk of an output write has finished.
  if ctl = 2 | ctl = 3 then
    if ctl = 2 then
      wl := S.inv_line;
    else
      wl := WRITE_LINE;
    end;
    for r : rob_t do
      if N.rob[r].st = B_ALLOC then
        if N.rob[r].line = wl then
          N.rob[r].acc[N.mem[wl]] := true;
        end;
      end;
    end;
  end;

  -- INSTALL
  if port_inst then
    alias m : S.mshr[inst] do
      N.tag[m.way] := m.line;
      N.vld[m.way][m.sect] := true;
      N.mshr[inst].install := false;
    end;
  end;

  -- COMPARE AND DECIDE
  N.prev_v := false;
  undefine N.prev;
  c_hitq := false;
  seq_take_c := false;
  if S.cmp.valid then
    alias c : S.cmp do
      hit := false;
      for w2 : way_t do
        if !hit & c.tags[w2] = c.line & S.vld[w2][c.sect] then
          hit := true;
          hway := w2;
        end;
      end;

      merged := false;
      missed := false;
      if !hit then
        -- merge into the registered match or the one-ahead allocation
        found := false;
        if c.match_v then
          if live_mshr(c.match) then
            found := true;
            fm := c.match;
          end;
        end;
        if !found & S.prev_v then
          if S.mshr[S.prev].line = c.line & live_mshr(S.prev) then
            found := true;
            fm := S.prev;
          end;
        end;
        if found & !S.bwd_busy & !bwd_start &
           S.mshr[fm].sect = c.sect &
           (exists e : merge_t do !S.merge[e].valid end) then
          merged := true;
          fe := 0;
          for e : merge_t do
            if !S.merge[e].valid then
              fe := e;
            end;
          end;
          N.merge[fe].valid := true;
          N.merge[fe].mshr := fm;
          N.merge[fe].rob := c.rob;
        end;

        -- miss
        if !merged & !found & !S.bwd_busy & !bwd_start &
           (exists m : mshr_t do S.mshr[m].st = M_FREE end) then
          present := false;
          for w2 : way_t do
            if !present & c.tags[w2] = c.line &
               (exists s : sect_t do S.vld[w2][s] end) then
              present := true;
              pway := w2;
            end;
          end;
          vway := 0;
          if present then
            missed := !S.pend[pway];
            vway := pway;
          else
            -- first empty eligible way from the pointer, else first eligible
            for j : 0..NUM_WAYS-1 do
              w := (S.ptr + j) % NUM_WAYS;
              if !missed & !S.pend[w] & !named_by_hit(w) &
                 !(exists s : sect_t do S.vld[w][s] end) then
                missed := true;
                vway := w;
              end;
            end;
            for j : 0..NUM_WAYS-1 do
              w := (S.ptr + j) % NUM_WAYS;
              if !missed & !S.pend[w] & !named_by_hit(w) then
                missed := true;
                vway := w;
              end;
            end;
          end;
          if missed then
            mm := 0;
            for m : mshr_t do
              if S.mshr[m].st = M_FREE then
                mm := m;
              end;
            end;
            N.mshr[mm].st := M_FILL;
            N.mshr[mm].stale := false;
            N.mshr[mm].err := false;
            N.mshr[mm].line := c.line;
            N.mshr[mm].sect := c.sect;
            N.mshr[mm].way := vway;
            N.mshr[mm].install := false;
            N.pend[vway] := true;
            if !present then
              for s : sect_t do
                N.vld[vway][s] := false;
              end;
            end;
            N.ptr := (vway + 1) % NUM_WAYS;
            N.prev_v := true;
            N.prev := mm;
          end;
        end;

        if !merged then
          k := S.issn;
          N.issq[k].line := c.line;
          N.issq[k].sect := c.sect;
          N.issq[k].rob := c.rob;
          N.issq[k].mshr_v := missed;
          if missed then
            N.issq[k].mshr := mm;
          else
            undefine N.issq[k].mshr;
          end;
          N.issn := N.issn + 1;
        end;
      else
        c_hitq := true;
      end;
    end;
  end;

  -- SEQUENCER
  -- replays first, then the hit queue, then a hit in compare. A beat is
  -- not read while a fill writes its bank or an R beat is written next.
  clear_seq(N.seq);
  seq_busy := false;
  for e : merge_t do
    if !seq_busy & S.merge[e].valid then
      if S.mshr[S.merge[e].mshr].st = M_DONE then
        alias m : S.mshr[S.merge[e].mshr] do
          if m.err & !S.rin.valid then
            seq_busy := true;
            N.seq.valid := true;
            N.seq.rob := S.merge[e].rob;
            N.seq.err := true;
            clear_merge(N.merge[e]);
          elsif !m.err & !S.rin.valid &
                !(S.rwr.valid & S.rwr.mshr_v & S.rwr.sect = m.sect) then
            seq_busy := true;
            N.seq.valid := true;
            N.seq.rob := S.merge[e].rob;
            N.seq.err := false;
            N.seq.data := S.bank[m.way][m.sect];
            clear_merge(N.merge[e]);
          else
            seq_busy := true;
          end;
        end;
      end;
    end;
  end;
  if !seq_busy & S.hitn > 0 then
    seq_busy := true;
    alias h : S.hitq[0] do
      if !S.rin.valid & !(S.rwr.valid & S.rwr.mshr_v & S.rwr.sect = h.sect) then
        N.seq.valid := true;
        N.seq.rob := h.rob;
        N.seq.err := false;
        N.seq.data := S.bank[h.way][h.sect];
        for i : 0..NUM_HITQ-2 do
          N.hitq[i] := S.hitq[i+1];
        end;
        undefine N.hitq[NUM_HITQ-1];
        N.hitn := S.hitn - 1;
      end;
    end;
  end;
  if c_hitq then
    if !seq_busy & S.hitn = 0 & !S.rin.valid &
       !(S.rwr.valid & S.rwr.mshr_v & S.rwr.sect = S.cmp.sect) then
      N.seq.valid := true;
      N.seq.rob := S.cmp.rob;
      N.seq.err := false;
      N.seq.data := S.bank[hway][S.cmp.sect];
    else
      N.hitq[N.hitn].way := hway;
      N.hitq[N.hitn].sect := S.cmp.sect;
      N.hitq[N.hitn].rob := S.cmp.rob;
      N.hitn := N.hitn + 1;
    end;
  end;

  -- ISSUE
  -- the head of the issue queue takes the lowest free ID
  if S.issn > 0 & (exists i : id_t do !S.ids[i].busy end) then
    found := false;
    for i : id_t do
      if !found & !S.ids[i].busy then
        found := true;
        alias q : S.issq[0] do
          N.ids[i].busy := true;
          N.ids[i].line := q.line;
          N.ids[i].sect := q.sect;
          N.ids[i].rob := q.rob;
          N.ids[i].mshr_v := q.mshr_v;
          if q.mshr_v then
            N.ids[i].mshr := q.mshr;
          end;
          N.ids[i].data.line := q.line;
          N.ids[i].data.sect := q.sect;
          N.ids[i].data.wgen := S.mem[q.line];
        end;
      end;
    end;
    -- pop the head, keeping an entry pushed in this cycle
    for i : 0..NUM_ISSQ-2 do
      N.issq[i] := N.issq[i+1];
    end;
    undefine N.issq[NUM_ISSQ-1];
    N.issn := N.issn - 1;
  end;

  -- R BEAT, INPUT REGISTER AND WRITE STAGE
  clear_beat(N.rin);
  if ret > 0 then
    alias i : S.ids[ret-1] do
      N.rin.valid := true;
      N.rin.rob := i.rob;
      N.rin.line := i.line;
      N.rin.sect := i.sect;
      N.rin.mshr_v := i.mshr_v;
      if i.mshr_v then
        N.rin.mshr := i.mshr;
      end;
      N.rin.data := i.data;
      N.rin.err := err;
    end;
    clear_id(N.ids[ret-1]);
  end;
  N.rwr := S.rin;

  if S.rwr.valid then
    assert !S.seq.valid "ROB write port taken twice";
    rob_write(N, S.rwr.rob, S.rwr.data, S.rwr.err);
    if S.rwr.mshr_v then
      alias m : S.mshr[S.rwr.mshr] do
        assert m.st = M_FILL "fill beat for an MSHR that is not filling";
        if !S.vld[m.way][m.sect] then
          if S.rwr.err then
            undefine N.bank[m.way][m.sect];
          else
            N.bank[m.way][m.sect] := S.rwr.data;
          end;
        end;
        N.mshr[S.rwr.mshr].err := S.rwr.err;
        N.mshr[S.rwr.mshr].st := M_DONE;
        N.mshr[S.rwr.mshr].install := !S.rwr.err & !N.mshr[S.rwr.mshr].stale;
      end;
    end;
  end;
  if S.seq.valid then
    rob_write(N, S.seq.rob, S.seq.data, S.seq.err);
  end;

  -- MSHR RELEASE
  -- a stale MSHR drops its install
  for m : mshr_t do
    if N.mshr[m].st = M_DONE then
      if N.mshr[m].stale then
        N.mshr[m].install := false;
      end;
    end;
  end;
  for m : mshr_t do
    if S.mshr[m].st = M_DONE & !N.mshr[m].install &
       !(exists e : merge_t do N.merge[e].valid & N.merge[e].mshr = m end) then
      N.pend[S.mshr[m].way] := false;
      clear_mshr(N.mshr[m]);
    end;
  end;

  -- DELIVERY
  if S.rob_used > 0 then
    if S.rob[S.rob_head].st = B_WRITTEN then
      clear_rob(N.rob[S.rob_head]);
      N.rob_head := (S.rob_head + 1) % NUM_ROB;
      N.rob_used := N.rob_used - 1;
    end;
  end;

  -- INTAKE
  if piece > 0 then
    N.req_v := true;
    N.req_line := (piece - 1) / NUM_SECTS;
    N.req_sect := (piece - 1) % NUM_SECTS;
  end;

  -- IDLE FIELDS
  -- A tag or a beat that no valid sector, MSHR or hit job refers to is
  -- never read again, so it is dropped to keep the state space small.
  for w2 : way_t do
    if !(exists s : sect_t do N.vld[w2][s] end) & !N.pend[w2] then
      N.tag[w2] := 0;
    end;
    for s : sect_t do
      if !N.vld[w2][s] &
         !(exists m : mshr_t do
             N.mshr[m].st != M_FREE & N.mshr[m].way = w2 & N.mshr[m].sect = s end) &
         !(exists i : 0..NUM_HITQ-1 do
             i < N.hitn & N.hitq[i].way = w2 & N.hitq[i].sect = s end) then
        undefine N.bank[w2][s];
      end;
    end;
  end;

  S := N;
end;
end;

-- PROPERTIES
invariant "valid sector holds the current line"
  forall w : way_t do forall s : sect_t do
    S.vld[w][s] ->
      (S.bank[w][s].line = S.tag[w] & S.bank[w][s].sect = s &
       (S.bank[w][s].wgen = S.mem[S.tag[w]] | walk_owed(S.tag[w])))
  end end;

invariant "no installable fill older than a walked write"
  forall m : mshr_t do
    (S.mshr[m].st != M_FREE & !walk_owed(S.mshr[m].line)) -> fill_current(m)
  end;

invariant "a way is pending for exactly its MSHR"
  forall w : way_t do
    S.pend[w] =
      (exists m : mshr_t do S.mshr[m].st != M_FREE & S.mshr[m].way = w end)
  end &
  forall m : mshr_t do forall n : mshr_t do
    (m != n & S.mshr[m].st != M_FREE & S.mshr[n].st != M_FREE) ->
      S.mshr[m].way != S.mshr[n].way
  end end;

invariant "one live MSHR per line"
  forall m : mshr_t do forall n : mshr_t do
    (m != n & live_mshr(m) & live_mshr(n)) -> S.mshr[m].line != S.mshr[n].line
  end end;

liveness "everything drains"
  S.rob_used = 0 & !S.req_v & S.inv = I_IDLE & S.walk = W_IDLE &
  (forall m : mshr_t do S.mshr[m].st = M_FREE end);
