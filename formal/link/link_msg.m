-- Neighbor link, message level

const
  -- Sizes. The run script also checks two pairs with one reset, and all
  -- four pairs when it is given --full.
  PAIRS : 3;
  CONTEXTS : 2;
  TAGS : 2;
  ENTRIES : 2;
  MAX_LEN : 3;
  CTRL_DEPTH : 4;
  REPORT_DEPTH : 3;
  RESETS : 0;

  -- Rounds that the partner reports erased, and reports that miss the
  -- owner's timeout while the partner is still up, in one run
  ERASURES : 1;
  LATE_REPORTS : 1;

  -- Protocol rules, each false brings back one hazard of the first plan
  REPORT_EVERY_ROUND : true;
  EPOCH_CHECK : true;
  CONTEXT_ORDER : true;
  ENTRY_AT_GO : true;
  KEEP_CAPTURED : true;
  QUIET_AFTER_RESET : true;

type
  tile_t : 0..1;
  pair_t : 0..PAIRS-1;
  holder_t : 0..PAIRS;
  ctx_t : 0..CONTEXTS-1;
  tag_t : 0..TAGS-1;
  len_t : 0..MAX_LEN;
  count_t : 0..MAX_LEN+1;
  gen_t : 0..RESETS;
  entry_count_t : 0..ENTRIES;

  life_t : enum { LIVE, IN_RESET, QUIET };
  merge_t : enum { M_NONE, M_QUEUED, M_HELD, M_GO, M_DECIDED, M_CAPTURED,
                   M_RUN, M_MERGED, M_OVER };
  split_t : enum { S_QUEUED, S_GO, S_DECIDED, S_CAPTURED, S_RUN, S_OVER };
  kind_t : enum { READY, GO, SPLIT_GO, HELLO, REPORT };

  -- Link message. pair, gen, index and old are model bookkeeping.
  msg_t : record
    kind : kind_t;
    tag : tag_t;
    epoch : boolean;
    dist : len_t;
    split : boolean;
    erased : boolean;
    pair : pair_t;
    gen : gen_t;
    index : count_t;
    old : boolean;
  end;

  ctrl_fifo_t : record
    count : 0..CTRL_DEPTH;
    slot : array [0..CTRL_DEPTH-1] of msg_t;
  end;

  report_fifo_t : record
    count : 0..REPORT_DEPTH;
    slot : array [0..REPORT_DEPTH-1] of msg_t;
  end;

  -- One merge and its split on one tile
  op_t : record
    merge : merge_t;
    split : split_t;
    round : len_t;
    len : len_t;
    epoch : boolean;
    broken : boolean;
    entry_m : boolean;
    entry_s : boolean;
    due : count_t;
    resolved : count_t;
    received : count_t;
    unreliable_m : boolean;
    unreliable_s : boolean;
    committed_m : boolean;
    committed_s : boolean;
    report_due : boolean;
    sent : count_t;
  end;

  tile_state_t : record
    life : life_t;
    op : array [pair_t] of op_t;
    holder : array [ctx_t] of holder_t;
    epoch : array [tag_t] of boolean;
    ready : array [tag_t] of boolean;
    ready_dist : array [tag_t] of len_t;
    ready_pair : array [tag_t] of pair_t;
    ready_gen : array [tag_t] of gen_t;
    last_valid : array [tag_t] of boolean;
    last_epoch : array [tag_t] of boolean;
    local_entry : boolean;
    capture_due : boolean;
    mask_ctx : array [ctx_t] of boolean;
  end;

var
  tile : array [tile_t] of tile_state_t;
  ctrl : array [tile_t] of ctrl_fifo_t;
  report : array [tile_t] of report_fifo_t;

  -- Model bookkeeping
  gen : array [pair_t] of gen_t;
  done : array [pair_t] of boolean;
  partner_clean : array [pair_t] of count_t;
  partner_split_clean : array [pair_t] of boolean;
  commits_m : array [pair_t] of 0..2;
  commits_s : array [pair_t] of 0..2;
  resets_left : 0..RESETS;
  erasures_left : 0..ERASURES;
  late_left : 0..LATE_REPORTS;
  repush_due : boolean;


-- Program, pushed in pair order on both tiles. A owns pairs 0 and 2, B owns
-- pairs 1 and 3. Pairs 0 and 1 both use context 0 on both tiles, pairs 2 and
-- 3 have a context each, and each tag carries two pairs in turn.

function owner_of(p : pair_t) : tile_t;
begin
  if p = 1 | p = 3 then return 1; else return 0; endif;
end;

function tag_of(p : pair_t) : tag_t;
begin
  if p = 1 | p = 3 then return 1; else return 0; endif;
end;

function ctx_of(p : pair_t) : ctx_t;
begin
  if p = 2 then return 1;
  elsif p = 3 then return 2;
  else return 0; endif;
end;

function patch_of(p : pair_t) : 0..1;
begin
  if p = 1 | p = 3 then return 1; else return 0; endif;
end;

function dist_of(x : tile_t) : len_t;
begin
  if x = 0 then return 2; else return 3; endif;
end;

function other(x : tile_t) : tile_t;
begin
  return 1 - x;
end;

function max_len(a : len_t; b : len_t) : len_t;
begin
  if a > b then return a; else return b; endif;
end;


-- Channel helpers

procedure send_ctrl(x : tile_t; kind : kind_t; tag : tag_t; epoch : boolean;
                    dist : len_t; p : pair_t);
var m : msg_t;
begin
  assert ctrl[x].count < CTRL_DEPTH "control queue overflow";
  undefine m;
  m.kind := kind;
  m.tag := tag;
  m.epoch := epoch;
  m.dist := dist;
  m.pair := p;
  m.gen := gen[p];
  ctrl[x].slot[ctrl[x].count] := m;
  ctrl[x].count := ctrl[x].count + 1;
end;

procedure send_hello(x : tile_t);
var m : msg_t;
begin
  assert ctrl[x].count < CTRL_DEPTH "control queue overflow";
  undefine m;
  m.kind := HELLO;
  ctrl[x].slot[ctrl[x].count] := m;
  ctrl[x].count := ctrl[x].count + 1;
end;

procedure send_report(x : tile_t; p : pair_t; epoch : boolean; index : count_t;
                      is_split : boolean; erased : boolean);
var m : msg_t;
begin
  assert report[x].count < REPORT_DEPTH "report beats overflow";
  undefine m;
  m.kind := REPORT;
  m.tag := tag_of(p);
  m.epoch := epoch;
  m.split := is_split;
  m.erased := erased;
  m.pair := p;
  m.gen := gen[p];
  m.index := index;
  m.old := false;
  report[x].slot[report[x].count] := m;
  report[x].count := report[x].count + 1;
end;

procedure pop_ctrl(x : tile_t);
begin
  for i : 0..CTRL_DEPTH-2 do
    if i + 1 < ctrl[x].count then
      ctrl[x].slot[i] := ctrl[x].slot[i + 1];
    endif;
  endfor;
  ctrl[x].count := ctrl[x].count - 1;
  undefine ctrl[x].slot[ctrl[x].count];
end;

procedure pop_report(x : tile_t);
begin
  for i : 0..REPORT_DEPTH-2 do
    if i + 1 < report[x].count then
      report[x].slot[i] := report[x].slot[i + 1];
    endif;
  endfor;
  report[x].count := report[x].count - 1;
  undefine report[x].slot[report[x].count];
end;

procedure flush(x : tile_t);
begin
  ctrl[x].count := 0;
  undefine ctrl[x].slot;
  report[x].count := 0;
  undefine report[x].slot;
end;

-- A report beat may arrive after the next phase 0, never after two
function stale_report(x : tile_t) : boolean;
begin
  return exists i : 0..REPORT_DEPTH-1 do
    i < report[x].count & report[x].slot[i].old
  endexists;
end;

function hello_in_flight(x : tile_t) : boolean;
begin
  return exists i : 0..CTRL_DEPTH-1 do
    i < ctrl[x].count & ctrl[x].slot[i].kind = HELLO
  endexists;
end;


-- Queue state helpers

procedure retire_op(x : tile_t; p : pair_t);
begin
  undefine tile[x].op[p];
  tile[x].op[p].merge := M_NONE;
end;

procedure queue_op(x : tile_t; p : pair_t);
begin
  undefine tile[x].op[p];
  tile[x].op[p].merge := M_QUEUED;
  tile[x].op[p].split := S_QUEUED;
end;

function is_owner(x : tile_t; p : pair_t) : boolean;
begin
  return owner_of(p) = x;
end;

function started(o : op_t) : boolean;
begin
  return o.merge = M_CAPTURED | o.merge = M_RUN | o.merge = M_MERGED
       | o.merge = M_OVER;
end;

-- The pairing holds its tag from READY or GO until its last round is settled
function paired(o : op_t) : boolean;
begin
  return o.merge != M_NONE & o.merge != M_QUEUED;
end;

function tag_busy(x : tile_t; t : tag_t) : boolean;
begin
  return exists q : pair_t do
    tag_of(q) = t & paired(tile[x].op[q])
    & !(is_owner(x, q) & tile[x].op[q].merge = M_OVER
        & tile[x].op[q].resolved = tile[x].op[q].len + 1)
  endexists;
end;

-- Every earlier instruction on the patch has left the queue, and its split
-- round ends before the round after next
function at_head(x : tile_t; p : pair_t) : boolean;
begin
  return forall q : pair_t do
    q >= p | patch_of(q) != patch_of(p) | tile[x].op[q].merge = M_NONE
    | (started(tile[x].op[q])
       & (tile[x].op[q].split = S_DECIDED | tile[x].op[q].split = S_RUN
          | tile[x].op[q].split = S_OVER))
  endforall;
end;

function ctx_free(x : tile_t; p : pair_t) : boolean;
begin
  return tile[x].holder[ctx_of(p)] = PAIRS
    & (!CONTEXT_ORDER
       | forall q : pair_t do
           q >= p | ctx_of(q) != ctx_of(p) | tile[x].op[q].merge != M_QUEUED
         endforall);
end;

function entries_free(x : tile_t) : entry_count_t;
var used : 0..2*PAIRS+1;
begin
  used := 0;
  if tile[x].local_entry then used := used + 1; endif;
  for q : pair_t do
    if is_owner(x, q) & tile[x].op[q].merge != M_NONE
       & tile[x].op[q].merge != M_QUEUED then
      if tile[x].op[q].entry_m then used := used + 1; endif;
      if tile[x].op[q].entry_s then used := used + 1; endif;
    endif;
  endfor;
  assert used <= ENTRIES "more commit entries in use than exist";
  return ENTRIES - used;
end;

procedure free_ctx(x : tile_t; p : pair_t);
begin
  if tile[x].holder[ctx_of(p)] = p then
    tile[x].holder[ctx_of(p)] := PAIRS;
  endif;
end;

-- Owner settles active round `resolved` of pair p
procedure resolve(x : tile_t; p : pair_t; erased : boolean);
begin
  alias o : tile[x].op[p] do
    if o.resolved < o.len then
      if erased then o.unreliable_m := true; endif;
    else
      if erased then o.unreliable_s := true; endif;
    endif;
    o.resolved := o.resolved + 1;
    if o.resolved = o.len + 1 then
      free_ctx(x, p);
      tile[x].last_valid[tag_of(p)] := true;
      tile[x].last_epoch[tag_of(p)] := o.epoch;
    endif;
  endalias;
end;

procedure finish_if_done(x : tile_t; p : pair_t);
begin
  alias o : tile[x].op[p] do
    if o.merge = M_OVER & o.committed_m & o.committed_s
       & o.resolved = o.len + 1 then
      done[p] := true;
      retire_op(x, p);
    endif;
  endalias;
end;

-- A retired owner instruction commits its ID as unreliable without running
procedure retire_commit(p : pair_t);
begin
  assert commits_m[p] = 0 & commits_s[p] = 0 "retired ID already committed";
  commits_m[p] := 1;
  commits_s[p] := 1;
end;

procedure wipe(x : tile_t);
begin
  for p : pair_t do
    retire_op(x, p);
  endfor;
  for c : ctx_t do
    tile[x].holder[c] := PAIRS;
    tile[x].mask_ctx[c] := false;
  endfor;
  for t : tag_t do
    tile[x].epoch[t] := false;
    tile[x].ready[t] := false;
    undefine tile[x].ready_dist[t];
    undefine tile[x].ready_pair[t];
    undefine tile[x].ready_gen[t];
    tile[x].last_valid[t] := false;
    undefine tile[x].last_epoch[t];
  endfor;
  tile[x].local_entry := false;
  tile[x].capture_due := false;
end;


-- Phase-0 decision of one tile

procedure advance(x : tile_t; p : pair_t);
begin
  alias o : tile[x].op[p] do
    if o.merge != M_NONE & o.merge != M_QUEUED then

      -- close the round that just ended
      if o.merge = M_RUN then
        if is_owner(x, p) then
          if o.due < o.len then
            o.due := o.due + 1;
          endif;
        elsif !o.broken then
          o.report_due := true;
        endif;
      endif;
      if o.split = S_RUN then
        o.split := S_OVER;
        if is_owner(x, p) then
          o.due := o.len + 1;
        elsif o.broken then
          free_ctx(x, p);
          retire_op(x, p);
        else
          o.report_due := true;
        endif;
      endif;

      -- step into the new round
      if o.merge = M_RUN then
        if o.round < o.len then
          o.round := o.round + 1;
        else
          o.merge := M_MERGED;
          undefine o.round;
        endif;
      elsif o.merge = M_CAPTURED then
        o.merge := M_RUN;
        o.round := 1;
      endif;
      if o.merge != M_NONE & o.split = S_CAPTURED then
        assert o.merge = M_MERGED | o.broken "split round inside the merge";
        o.split := S_RUN;
        o.merge := M_OVER;
        undefine o.round;
      endif;
      if o.merge = M_DECIDED then
        error "start decided but its mask was never captured";
      endif;

      -- promised starts become decisions
      if o.merge = M_GO then
        o.merge := M_DECIDED;
        tile[x].capture_due := true;
        if is_owner(x, p) & !ENTRY_AT_GO then
          assert entries_free(x) > 0 "promised start without a commit entry";
          o.entry_m := true;
        endif;
      endif;
      if o.merge != M_NONE & o.split = S_GO then
        o.split := S_DECIDED;
        tile[x].capture_due := true;
        if is_owner(x, p) & !ENTRY_AT_GO then
          assert entries_free(x) > 0 "promised split without a commit entry";
          o.entry_s := true;
        endif;
      endif;
    endif;
  endalias;
end;

procedure grant(x : tile_t; p : pair_t);
var t : tag_t;
begin
  t := tag_of(p);
  alias o : tile[x].op[p] do
    if !is_owner(x, p) then

      -- partner reserves its context and repeats READY while held
      if o.merge = M_QUEUED & at_head(x, p) & ctx_free(x, p) & !tag_busy(x, t) then
        o.merge := M_HELD;
        tile[x].holder[ctx_of(p)] := p;
        send_ctrl(x, READY, t, tile[x].epoch[t], dist_of(x), p);
      elsif o.merge = M_HELD then
        send_ctrl(x, READY, t, tile[x].epoch[t], dist_of(x), p);
      elsif started(o) & o.broken & o.split = S_QUEUED then
        o.split := S_DECIDED;
        tile[x].capture_due := true;
      endif;

    else

      -- owner grants GO one round ahead
      if o.merge = M_QUEUED & at_head(x, p) & ctx_free(x, p) & !tag_busy(x, t)
         & tile[x].ready[t] & (!ENTRY_AT_GO | entries_free(x) > 0) then
        assert tile[x].ready_pair[t] = p & tile[x].ready_gen[t] = gen[p]
          "READY of another merge paired this one";
        o.merge := M_GO;
        o.len := max_len(dist_of(x), tile[x].ready_dist[t]);
        o.epoch := tile[x].epoch[t];
        o.broken := false;
        o.entry_m := ENTRY_AT_GO;
        o.entry_s := false;
        o.due := 0;
        o.resolved := 0;
        o.received := 0;
        o.unreliable_m := false;
        o.unreliable_s := false;
        o.committed_m := false;
        o.committed_s := false;
        tile[x].holder[ctx_of(p)] := p;
        tile[x].ready[t] := false;
        undefine tile[x].ready_dist[t];
        undefine tile[x].ready_pair[t];
        undefine tile[x].ready_gen[t];
        if EPOCH_CHECK then
          tile[x].epoch[t] := !tile[x].epoch[t];
        endif;
        send_ctrl(x, GO, t, o.epoch, o.len, p);

      -- split: SPLIT-GO one round ahead, or a local split once broken
      elsif started(o) & o.merge != M_OVER & o.split = S_QUEUED
            & (!ENTRY_AT_GO | entries_free(x) > 0) then
        if o.broken then
          o.split := S_DECIDED;
          o.entry_s := true;
          o.due := o.len;
          tile[x].capture_due := true;
        elsif o.merge = M_MERGED | (o.merge = M_RUN & o.round + 1 >= o.len) then
          o.split := S_GO;
          o.entry_s := ENTRY_AT_GO;
          send_ctrl(x, SPLIT_GO, t, o.epoch, 0, p);
        endif;
      endif;
    endif;
  endalias;
end;

procedure take_local(x : tile_t; want : boolean);
begin
  if want & !tile[x].local_entry & entries_free(x) > 0 then
    tile[x].local_entry := true;
  endif;
end;


-- Receive side

procedure hello(x : tile_t);
begin
  for p : pair_t do
    alias o : tile[x].op[p] do
      if o.merge = M_QUEUED | o.merge = M_HELD | o.merge = M_GO
         | o.merge = M_DECIDED | (!KEEP_CAPTURED & o.merge = M_CAPTURED) then
        if is_owner(x, p) then
          retire_commit(p);
        endif;
        free_ctx(x, p);
        retire_op(x, p);
      elsif started(o) then
        o.broken := true;
        if !is_owner(x, p) then
          o.report_due := false;
          if o.merge = M_OVER & o.split = S_OVER then
            free_ctx(x, p);
            retire_op(x, p);
          endif;
        endif;
      endif;
    endalias;
  endfor;
  for t : tag_t do
    tile[x].epoch[t] := false;
    tile[x].ready[t] := false;
    undefine tile[x].ready_dist[t];
    undefine tile[x].ready_pair[t];
    undefine tile[x].ready_gen[t];
    tile[x].last_valid[t] := false;
    undefine tile[x].last_epoch[t];
  endfor;

  -- beats sent before the HELLO arrive inside the neighbor's quiet time
  if QUIET_AFTER_RESET then
    flush(x);
  endif;
end;

procedure receive_ready(x : tile_t; m : msg_t);
begin
  if owner_of(m.pair) != x then
    error "READY on a tag that this tile does not own";
  endif;
  if !EPOCH_CHECK | m.epoch = tile[x].epoch[m.tag] then
    tile[x].ready[m.tag] := true;
    tile[x].ready_dist[m.tag] := m.dist;
    tile[x].ready_pair[m.tag] := m.pair;
    tile[x].ready_gen[m.tag] := m.gen;
  endif;
end;

procedure receive_go(x : tile_t; m : msg_t);
var found : boolean;
begin
  found := false;
  for p : pair_t do
    if !is_owner(x, p) & tag_of(p) = m.tag & tile[x].op[p].merge = M_HELD then
      found := true;
      if EPOCH_CHECK & m.epoch != tile[x].epoch[m.tag] then
        error "GO with another epoch";
      endif;
      assert m.pair = p & m.gen = gen[p] "owner and partner disagree on the merge";
      tile[x].op[p].merge := M_GO;
      tile[x].op[p].len := m.dist;
      tile[x].op[p].epoch := m.epoch;
      tile[x].op[p].broken := false;
      tile[x].op[p].report_due := false;
      tile[x].op[p].sent := 0;
      if EPOCH_CHECK then
        tile[x].epoch[m.tag] := !tile[x].epoch[m.tag];
      endif;
    endif;
  endfor;
  if !found then
    error "GO without a held partner";
  endif;
end;

procedure receive_split_go(x : tile_t; m : msg_t);
var found : boolean;
begin
  found := false;
  for p : pair_t do
    alias o : tile[x].op[p] do
      if !is_owner(x, p) & tag_of(p) = m.tag & started(o) & !o.broken
         & o.merge != M_OVER & o.split = S_QUEUED
         & (!EPOCH_CHECK | o.epoch = m.epoch) then
        found := true;
        assert m.pair = p & m.gen = gen[p] "SPLIT-GO of another merge";
        o.split := S_GO;
      endif;
    endalias;
  endfor;
  if !found then
    error "SPLIT-GO without a running partner merge";
  endif;
end;

procedure receive_report(x : tile_t; m : msg_t);
var found : boolean;
begin
  found := false;
  for p : pair_t do
    alias o : tile[x].op[p] do
      if is_owner(x, p) & tag_of(p) = m.tag & started(o)
         & o.resolved <= o.len & (!EPOCH_CHECK | o.epoch = m.epoch) then
        found := true;
        if !REPORT_EVERY_ROUND & m.index > 0 & m.index < o.len then

          -- as first planned, an erasure notice marks the merge
          o.unreliable_m := true;
        else
          if !REPORT_EVERY_ROUND & m.index = o.len then

            -- as first planned, a round without a notice counts as clean
            while o.resolved < o.len do
              resolve(x, p, false);
            endwhile;
            o.received := o.len;
          endif;
          assert o.received < o.due "report ahead of its round";
          assert m.pair = p & m.gen = gen[p] & m.split = (o.received = o.len)
            "report of another merge";
          if REPORT_EVERY_ROUND then
            assert m.index = o.received "report of another round";
          endif;
          if o.received >= o.resolved then
            resolve(x, p, m.erased);
          endif;
          o.received := o.received + 1;
        endif;
      endif;
    endalias;
  endfor;

  -- a late report of a settled pairing is dropped
  if !found then
    if !(tile[x].last_valid[m.tag] & tile[x].last_epoch[m.tag] = m.epoch)
       & !(exists p : pair_t do
             is_owner(x, p) & tag_of(p) = m.tag & started(tile[x].op[p])
           endexists) then
      error "report on a tag with no merge";
    endif;
    assert !(exists p : pair_t do
               is_owner(x, p) & m.pair = p & m.gen = gen[p]
               & started(tile[x].op[p])
               & tile[x].op[p].resolved <= m.index
             endexists) "awaited report dropped";
  endif;
end;

procedure receive(x : tile_t; m : msg_t);
begin
  if tile[x].life = IN_RESET then
    -- lost in reset
  elsif m.kind = HELLO then
    hello(x);
  elsif tile[x].life = QUIET & QUIET_AFTER_RESET then
    -- dropped in the quiet time after reset
  elsif m.kind = READY then
    receive_ready(x, m);
  elsif m.kind = GO then
    receive_go(x, m);
  elsif m.kind = SPLIT_GO then
    receive_split_go(x, m);
  else
    receive_report(x, m);
  endif;
end;


-- The partner will still send, or has sent, the report that the owner of
-- pair p waits for. A timeout ahead of it models a partner with a later
-- deadline, and only LATE_REPORTS of those are taken.
function report_coming(x : tile_t; p : pair_t) : boolean;
var y : tile_t;
begin
  y := other(x);
  alias o : tile[x].op[p] do
    if !REPORT_EVERY_ROUND & o.resolved > 0 & o.resolved < o.len then
      return false;
    endif;
    return (exists i : 0..REPORT_DEPTH-1 do
              i < report[y].count & report[y].slot[i].pair = p
              & report[y].slot[i].gen = gen[p]
              & report[y].slot[i].index = o.resolved
            endexists)
      | (tile[y].life = LIVE & started(tile[y].op[p]) & !tile[y].op[p].broken
         & tile[y].op[p].sent <= o.resolved);
  endalias;
end;

procedure capture(x : tile_t);
begin
  for p : pair_t do
    alias o : tile[x].op[p] do
      if o.merge = M_DECIDED then
        if is_owner(x, p) then
          assert o.entry_m "owner starts without a commit entry";
        endif;
        assert tile[x].holder[ctx_of(p)] = p "start without its context";
        o.merge := M_CAPTURED;
        tile[x].mask_ctx[ctx_of(p)] := true;
      elsif o.merge != M_NONE & o.split = S_DECIDED then
        if is_owner(x, p) then
          assert o.entry_s "owner splits without a commit entry";
        endif;
        o.split := S_CAPTURED;
        tile[x].mask_ctx[ctx_of(p)] := true;
      endif;
    endalias;
  endfor;
  tile[x].capture_due := false;
end;

-- Beats sent at phase 0 arrive after the phase-1 capture, and only HELLO
-- is sent at other times
function capture_pending() : boolean;
begin
  return tile[0].capture_due | tile[1].capture_due;
end;

-- Report beats, link timeouts and commits commute with the control beats of
-- the round, so they are taken after them
function control_settled() : boolean;
begin
  return !capture_pending() & ctrl[0].count = 0 & ctrl[1].count = 0;
end;


startstate "both tiles running, every pair queued"
begin
  for x : tile_t do
    tile[x].life := LIVE;
    wipe(x);
    for p : pair_t do
      queue_op(x, p);
    endfor;
    ctrl[x].count := 0;
    undefine ctrl[x].slot;
    report[x].count := 0;
    undefine report[x].slot;
  endfor;
  for p : pair_t do
    gen[p] := 0;
    done[p] := false;
    partner_clean[p] := 0;
    partner_split_clean[p] := false;
    commits_m[p] := 0;
    commits_s[p] := 0;
  endfor;
  resets_left := RESETS;
  erasures_left := ERASURES;
  late_left := LATE_REPORTS;
  repush_due := false;
end;


-- Round boundary on both tiles at once. A local operation on tile A may take
-- a commit entry ahead of the link requests, or give one back.

ruleset local_op : 0..2 do
  rule "phase 0"
    control_settled() & !stale_report(0) & !stale_report(1)
    & !(exists x : tile_t do exists p : pair_t do
          !is_owner(x, p) & started(tile[x].op[p]) & tile[x].op[p].report_due
        endexists endexists)
  ==>
  begin
    if local_op = 2 then
      tile[0].local_entry := false;
    endif;
    for x : tile_t do
      for i : 0..REPORT_DEPTH-1 do
        if i < report[x].count then
          report[x].slot[i].old := true;
        endif;
      endfor;
      if tile[x].life = LIVE then

        -- check the captured masks against the rounds that start
        for c : ctx_t do
          if tile[x].mask_ctx[c] then
            assert exists p : pair_t do
                ctx_of(p) = c & (tile[x].op[p].merge = M_CAPTURED
                                 | (tile[x].op[p].merge != M_NONE
                                    & tile[x].op[p].split = S_CAPTURED))
              endexists "mask activates a context that no operation holds";
            tile[x].mask_ctx[c] := false;
          endif;
        endfor;

        for p : pair_t do
          advance(x, p);
        endfor;
        take_local(x, x = 0 & local_op = 1);
        for p : pair_t do
          grant(x, p);
        endfor;
      endif;
    endfor;
  end;
endruleset;

rule "capture mask frames"
  capture_pending()
==>
begin
  for x : tile_t do
    if tile[x].life = LIVE & tile[x].capture_due then
      capture(x);
    endif;
  endfor;
end;

ruleset x : tile_t do

  rule "control beat arrives"
    ctrl[x].count > 0 & (ctrl[x].slot[0].kind = HELLO | !capture_pending())
  ==>
  var m : msg_t;
  begin
    m := ctrl[x].slot[0];
    pop_ctrl(x);
    receive(other(x), m);
  end;

  rule "report beat arrives"
    report[x].count > 0 & control_settled()
  ==>
  var m : msg_t;
  begin
    m := report[x].slot[0];
    pop_report(x);
    receive(other(x), m);
  end;

  rule "reset"
    resets_left > 0 & tile[x].life = LIVE
  ==>
  begin
    resets_left := resets_left - 1;
    tile[x].life := IN_RESET;
    wipe(x);
    repush_due := true;
  end;

  -- Reset loses the newest beats, still inside the sender, never older ones
  rule "beat lost in the reset of its sender"
    tile[x].life = IN_RESET & ctrl[x].count > 0
  ==>
  begin
    ctrl[x].count := ctrl[x].count - 1;
    undefine ctrl[x].slot[ctrl[x].count];
  end;

  rule "report lost in the reset of its sender"
    tile[x].life = IN_RESET & report[x].count > 0
  ==>
  begin
    report[x].count := report[x].count - 1;
    undefine report[x].slot[report[x].count];
  end;

  rule "leave reset, send HELLO"
    tile[x].life = IN_RESET & ctrl[x].count = 0 & report[x].count = 0
  ==>
  begin
    if QUIET_AFTER_RESET then
      tile[x].life := QUIET;
    else
      tile[x].life := LIVE;
    endif;
    send_hello(x);
  end;

  rule "quiet time ends"
    tile[x].life = QUIET & !hello_in_flight(x)
  ==>
  begin
    tile[x].life := LIVE;
  end;

endruleset;

ruleset x : tile_t; p : pair_t; erased : boolean do

  rule "partner reports a round"
    control_settled() & tile[x].life = LIVE & !is_owner(x, p)
    & started(tile[x].op[p]) & tile[x].op[p].report_due
    & (!erased | erasures_left > 0)
  ==>
  begin
    if erased then
      erasures_left := erasures_left - 1;
    endif;
    alias o : tile[x].op[p] do
      if !erased & o.sent < o.len & partner_clean[p] = o.sent then
        partner_clean[p] := partner_clean[p] + 1;
      endif;
      if !erased & o.sent = o.len then
        partner_split_clean[p] := true;
      endif;
      if REPORT_EVERY_ROUND | o.sent = 0 | o.sent = o.len | erased then
        send_report(x, p, o.epoch, o.sent, o.sent = o.len, erased);
      endif;
      o.report_due := false;
      o.sent := o.sent + 1;
      if o.sent = o.len + 1 then
        free_ctx(x, p);
        retire_op(x, p);
      endif;
    endalias;
  end;

endruleset;

ruleset x : tile_t; p : pair_t do

  rule "owner link timeout"
    control_settled() & tile[x].life = LIVE & is_owner(x, p)
    & started(tile[x].op[p]) & tile[x].op[p].resolved < tile[x].op[p].due
    & (late_left > 0 | !report_coming(x, p))
  ==>
  begin
    if report_coming(x, p) then
      late_left := late_left - 1;
    endif;
    alias o : tile[x].op[p] do
      resolve(x, p, REPORT_EVERY_ROUND | o.resolved = 0 | o.resolved = o.len
                    | o.broken);
    endalias;
  end;

  rule "merge commits"
    control_settled() & tile[x].life = LIVE & is_owner(x, p)
    & started(tile[x].op[p]) & !tile[x].op[p].committed_m
    & tile[x].op[p].resolved >= tile[x].op[p].len
  ==>
  begin
    alias o : tile[x].op[p] do
      assert o.entry_m "merge commits without its entry";
      assert commits_m[p] = 0 "merge ID commits twice";
      assert o.unreliable_m | partner_clean[p] >= o.len
        "merge commits reliable without a clean report of every round";
      commits_m[p] := 1;
      o.committed_m := true;
      o.entry_m := false;
      finish_if_done(x, p);
    endalias;
  end;

  rule "split commits"
    control_settled() & tile[x].life = LIVE & is_owner(x, p)
    & tile[x].op[p].merge = M_OVER & !tile[x].op[p].committed_s
    & tile[x].op[p].resolved = tile[x].op[p].len + 1
  ==>
  begin
    alias o : tile[x].op[p] do
      assert o.entry_s "split commits without its entry";
      assert commits_s[p] = 0 "split ID commits twice";
      assert o.unreliable_s | partner_split_clean[p]
        "split commits reliable without a clean report";
      commits_s[p] := 1;
      o.committed_s := true;
      o.entry_s := false;
      finish_if_done(x, p);
    endalias;
  end;

endruleset;

-- Software pushes the unfinished pairs again on both tiles once the link is
-- back up and neither tile holds any of them
rule "software pushes again after a reset"
  repush_due & tile[0].life = LIVE & tile[1].life = LIVE
  & !hello_in_flight(0) & !hello_in_flight(1)
  & (forall x : tile_t do forall p : pair_t do
       tile[x].op[p].merge = M_NONE
     endforall endforall)
==>
begin
  for p : pair_t do
    if !done[p] then
      gen[p] := gen[p] + 1;
      partner_clean[p] := 0;
      partner_split_clean[p] := false;
      commits_m[p] := 0;
      commits_s[p] := 0;
      for x : tile_t do
        queue_op(x, p);
      endfor;
    endif;
  endfor;
  repush_due := false;
end;

rule "no more resets"
  resets_left > 0
==>
begin
  resets_left := 0;
end;


-- Ownership: one holder per context, and every holding pair is the holder
invariant "context held by one operation"
  forall x : tile_t do forall p : pair_t do
    (tile[x].op[p].merge = M_HELD | tile[x].op[p].merge = M_GO
     | tile[x].op[p].merge = M_DECIDED | tile[x].op[p].merge = M_CAPTURED
     | tile[x].op[p].merge = M_RUN | tile[x].op[p].merge = M_MERGED)
    -> tile[x].holder[ctx_of(p)] = p
  endforall endforall;

-- Order: both halves of an unbroken pairing run the same rounds
invariant "owner and partner in step"
  forall p : pair_t do
    (started(tile[0].op[p]) & started(tile[1].op[p])
     & !tile[0].op[p].broken & !tile[1].op[p].broken)
    -> ((tile[0].op[p].merge = M_RUN) = (tile[1].op[p].merge = M_RUN)
        & (tile[0].op[p].merge = M_RUN -> tile[0].op[p].round = tile[1].op[p].round)
        & ((tile[0].op[p].split = S_RUN) = (tile[1].op[p].split = S_RUN)))
  endforall;

-- Every ID commits exactly once
invariant "finished pairs committed once"
  forall p : pair_t do
    done[p] -> (commits_m[p] = 1 & commits_s[p] = 1)
  endforall;

-- Deadlock: from every state, with no further reset, every pair can finish
liveness "every pair finishes"
  forall p : pair_t do done[p] endforall
  & forall x : tile_t do forall p : pair_t do
      tile[x].op[p].merge = M_NONE
    endforall endforall;
