-- Neighbor link, cycle by cycle

const
  -- Timing. The round is cut to 16 cycles and every phase that the link
  -- uses keeps its place: 0 decides, 1 captures the mask, D+3 closes.
  ROUND : 16;
  DEADLINE : 4;
  TIMEOUT : 8;
  QUIET_CYCLES : 16;
  LEN : 2;
  CTRL_DEPTH : 4;
  OTHER_CTRL : 2;
  OTHER_REPORTS : 2;
  RESETS : 1;
  HELD_ROUNDS : 3;

  -- B may close its read-out this many cycles after D+3, as a partner
  -- with a later deadline does. A round that closes up to TIMEOUT - 3
  -- cycles late must still not be erased.
  PARTNER_LATE : 6;

  -- Protocol rules, each false brings back one hazard of the first plan
  HELLO_BLOCKS_GRANT : true;
  REPORT_WINS_TIE : true;
  HELLO_FLUSHES_TX : true;

  CLOSE_PHASE : DEADLINE + 3;
  LAST_CLOSE : CLOSE_PHASE + PARTNER_LATE;
  AGE_MIN : 0 - CLOSE_PHASE - 2 * ROUND;

type
  -- Tile 0 is A, the owner, and tile 1 is B, the partner
  tile_t : 0..1;
  phase_t : 0..ROUND-1;
  gen_t : 0..RESETS;
  index_t : 0..LEN;
  count_t : 0..LEN+1;
  age_t : AGE_MIN..TIMEOUT;

  life_t : enum { LIVE, IN_RESET, QUIET };
  kind_t : enum { NONE, READY, GO, SPLIT_GO, HELLO, OTHER, REPORT };
  merge_t : enum { M_NONE, M_QUEUED, M_HELD, M_GO, M_DECIDED, M_CAPTURED,
                   M_RUN, M_MERGED, M_OVER };
  split_t : enum { S_QUEUED, S_GO, S_DECIDED, S_CAPTURED, S_RUN, S_OVER };

  -- Link beat. gen, index and stale are model bookkeeping.
  beat_t : record
    kind : kind_t;
    epoch : boolean;
    index : index_t;
    gen : gen_t;
    stale : boolean;
  end;

  op_t : record
    merge : merge_t;
    split : split_t;
    round : 0..LEN;
    epoch : boolean;
    broken : boolean;
    due : count_t;
    resolved : count_t;
    received : count_t;
    age : age_t;
    open : boolean;
    pending : boolean;
    sent : count_t;
    held : 0..HELD_ROUNDS;
  end;

  tile_state_t : record
    life : life_t;
    timer : 0..QUIET_CYCLES;
    op : op_t;
    epoch : boolean;
    ready : boolean;
    ready_epoch : boolean;
    ready_gen : gen_t;
    last_valid : boolean;
    last_epoch : boolean;
    fifo_count : 0..CTRL_DEPTH;
    fifo : array [0..CTRL_DEPTH-1] of beat_t;
    tx : beat_t;
    rx : beat_t;
    other_left : 0..OTHER_REPORTS;
  end;

var
  phase : phase_t;
  tile : array [tile_t] of tile_state_t;

  -- Model bookkeeping
  gen : gen_t;
  reports_sent : count_t;
  partner_late : boolean;
  resets_left : 0..RESETS;
  repush_due : boolean;


function other(x : tile_t) : tile_t;
begin
  return 1 - x;
end;

function started(o : op_t) : boolean;
begin
  return o.merge = M_CAPTURED | o.merge = M_RUN | o.merge = M_MERGED
       | o.merge = M_OVER;
end;

procedure no_beat(var b : beat_t);
begin
  undefine b;
  b.kind := NONE;
end;

procedure idle_op(var o : op_t);
begin
  undefine o;
  o.merge := M_NONE;
end;

procedure queue_op(var o : op_t);
begin
  undefine o;
  o.merge := M_QUEUED;
  o.split := S_QUEUED;
  o.held := 0;
end;

procedure enqueue(x : tile_t; kind : kind_t; epoch : boolean);
var b : beat_t;
begin
  assert tile[x].fifo_count < CTRL_DEPTH "control queue overflow";
  undefine b;
  b.kind := kind;
  b.epoch := epoch;
  b.gen := gen;
  b.stale := false;
  tile[x].fifo[tile[x].fifo_count] := b;
  tile[x].fifo_count := tile[x].fifo_count + 1;
end;

procedure flush_fifo(x : tile_t);
begin
  tile[x].fifo_count := 0;
  undefine tile[x].fifo;
end;

procedure wipe(x : tile_t);
begin
  idle_op(tile[x].op);
  tile[x].epoch := false;
  tile[x].ready := false;
  undefine tile[x].ready_epoch;
  undefine tile[x].ready_gen;
  tile[x].last_valid := false;
  undefine tile[x].last_epoch;
  flush_fifo(x);
  no_beat(tile[x].tx);
  no_beat(tile[x].rx);
end;

-- Every beat from y to x still queued or on the wire was sent before y saw
-- the HELLO of x
procedure mark_stale(y : tile_t);
var x : tile_t;
begin
  x := other(y);
  for i : 0..CTRL_DEPTH-1 do
    if i < tile[y].fifo_count then
      tile[y].fifo[i].stale := true;
    endif;
  endfor;
  if tile[y].tx.kind != NONE then
    tile[y].tx.stale := true;
  endif;
  if tile[x].rx.kind != NONE then
    tile[x].rx.stale := true;
  endif;
end;


-- Owner settles its oldest open round
procedure resolve(var o : op_t);
begin
  o.resolved := o.resolved + 1;
  if o.resolved < o.due then
    o.age := o.age - ROUND;
  endif;
end;


-- Receive side, one beat decoded per cycle

procedure hello(x : tile_t);
begin
  alias o : tile[x].op do
    if o.merge = M_QUEUED | o.merge = M_HELD | o.merge = M_GO
       | o.merge = M_DECIDED then
      idle_op(o);
    elsif started(o) then
      o.broken := true;
      if x = 1 then
        o.pending := false;
        o.open := false;
        if o.split = S_OVER then
          idle_op(o);
        endif;
      endif;
    endif;
  endalias;
  tile[x].epoch := false;
  tile[x].ready := false;
  undefine tile[x].ready_epoch;
  undefine tile[x].ready_gen;
  tile[x].last_valid := false;
  undefine tile[x].last_epoch;
  mark_stale(x);
  if HELLO_FLUSHES_TX then
    flush_fifo(x);
  endif;
end;

-- Returns true when a report settles the owner's oldest open round
function decode(x : tile_t; b : beat_t) : boolean;
var settled : boolean;
begin
  settled := false;
  if tile[x].life = IN_RESET | b.kind = NONE | b.kind = OTHER then
    return false;
  endif;
  if b.kind = HELLO then
    hello(x);
    return false;
  endif;
  if tile[x].life = QUIET then
    return false;
  endif;
  assert !b.stale "beat sent before the HELLO decoded after the quiet time";

  alias o : tile[x].op do
    switch b.kind
    case READY:
      if x != 0 then error "READY at the partner"; endif;
      if b.epoch = tile[x].epoch then
        tile[x].ready := true;
        tile[x].ready_epoch := b.epoch;
        tile[x].ready_gen := b.gen;
      endif;
    case GO:
      if x != 1 | o.merge != M_HELD then error "GO without a held partner"; endif;
      if b.epoch != tile[x].epoch then error "GO with another epoch"; endif;
      assert b.gen = gen "GO of another merge";
      if phase = 0 then error "GO decoded too late for the next decision"; endif;
      o.merge := M_GO;
      o.epoch := b.epoch;
      o.broken := false;
      o.sent := 0;
      o.open := false;
      o.pending := false;
      tile[x].epoch := !tile[x].epoch;
    case SPLIT_GO:
      if x != 1 | !started(o) | o.broken | o.split != S_QUEUED
         | o.merge = M_OVER | o.epoch != b.epoch then
        error "SPLIT-GO without a running partner merge";
      endif;
      if phase = 0 then error "SPLIT-GO decoded too late for the next decision"; endif;
      o.split := S_GO;
    case REPORT:
      if x != 0 then error "report at the partner"; endif;
      if started(o) & o.epoch = b.epoch & o.resolved <= LEN then
        assert o.received < o.due "report ahead of its round";
        assert b.gen = gen & b.index = o.received "report of another merge or round";
        if o.received >= o.resolved then
          settled := true;
        endif;
        o.received := o.received + 1;
      elsif !started(o) & !(tile[x].last_valid & tile[x].last_epoch = b.epoch) then
        error "report with no merge to take it";
      endif;
    else
      error "unknown beat";
    endswitch;
  endalias;
  return settled;
end;


-- Phase-0 decision, capture and the parity windows

procedure decide(x : tile_t; blocked : boolean);
begin
  alias o : tile[x].op do

    -- step the running pairing
    if o.merge = M_RUN then
      if x = 0 then
        if o.due = o.resolved then
          o.age := 1 - CLOSE_PHASE;
        endif;
        o.due := o.due + 1;
      elsif !o.broken then
        o.open := true;
      endif;
      if o.round < LEN then
        o.round := o.round + 1;
      else
        o.merge := M_MERGED;
        undefine o.round;
      endif;
    elsif o.merge = M_CAPTURED then
      o.merge := M_RUN;
      o.round := 1;
    endif;
    if o.merge != M_NONE & o.split = S_RUN then
      o.split := S_OVER;
      if x = 0 then
        if o.due = o.resolved then
          o.age := 1 - CLOSE_PHASE;
        endif;
        o.due := LEN + 1;
      elsif o.broken then
        idle_op(o);
      else
        o.open := true;
      endif;
    endif;
    if o.merge != M_NONE & o.split = S_CAPTURED then
      o.split := S_RUN;
      o.merge := M_OVER;
      undefine o.round;
    endif;
    if o.merge = M_GO then
      o.merge := M_DECIDED;
    endif;
    if o.merge != M_NONE & o.split = S_GO then
      o.split := S_DECIDED;
    endif;

    -- requests on the link
    if !blocked then
      if x = 1 then
        if o.merge = M_QUEUED then
          o.merge := M_HELD;
          enqueue(x, READY, tile[x].epoch);
        elsif o.merge = M_HELD then
          o.held := o.held + 1;
          assert o.held < HELD_ROUNDS "partner held with no GO";
          enqueue(x, READY, tile[x].epoch);
        elsif started(o) & o.broken & o.split = S_QUEUED then
          o.split := S_DECIDED;
        endif;
      else
        if o.merge = M_QUEUED & tile[x].ready then
          assert tile[x].ready_gen = gen "READY of another merge paired this one";
          o.merge := M_GO;
          o.epoch := tile[x].epoch;
          o.broken := false;
          o.due := 0;
          o.resolved := 0;
          o.received := 0;
          tile[x].epoch := !tile[x].epoch;
          tile[x].ready := false;
          undefine tile[x].ready_epoch;
          undefine tile[x].ready_gen;
          enqueue(x, GO, o.epoch);
        elsif started(o) & o.merge != M_OVER & o.split = S_QUEUED then
          if o.broken then
            o.split := S_DECIDED;
            if o.due = o.resolved & o.due < LEN then
              o.age := 1 - CLOSE_PHASE;
            endif;
            o.due := LEN;
          elsif o.merge = M_MERGED | (o.merge = M_RUN & o.round + 1 >= LEN) then
            o.split := S_GO;
            enqueue(x, SPLIT_GO, o.epoch);
          endif;
        endif;
      endif;
    endif;
  endalias;
end;

procedure capture(x : tile_t);
begin
  alias o : tile[x].op do
    if o.merge = M_DECIDED then
      if x = 0 then
        assert tile[1].life != LIVE | tile[1].op.merge = M_DECIDED
               | tile[1].op.merge = M_CAPTURED
          "owner starts a merge that its partner was not told of";
      endif;
      o.merge := M_CAPTURED;
    elsif o.merge != M_NONE & o.split = S_DECIDED then
      o.split := S_CAPTURED;
    endif;
  endalias;
end;


startstate "one merge queued on both tiles"
begin
  phase := 0;
  for x : tile_t do
    tile[x].life := LIVE;
    tile[x].timer := 0;
    wipe(x);
    queue_op(tile[x].op);
    tile[x].other_left := OTHER_REPORTS;
  endfor;
  gen := 0;
  reports_sent := 0;
  partner_late := false;
  resets_left := RESETS;
  repush_due := false;
end;


-- One clock edge. reset picks a tile to reset in this cycle, other_report
-- puts a report beat of another tag on the transmit side of A, close ends
-- the read-out of B early, and queued puts control beats of other tags in
-- the queue of A at phase 0, ahead of its own.

ruleset reset : 0..2; other_report : boolean; close : boolean;
        queued : 0..OTHER_CTRL do
  rule "clock"
    (reset = 0 | (resets_left > 0 & tile[reset - 1].life = LIVE))
    & (!other_report | (tile[0].other_left > 0 & tile[0].life = LIVE))
    & (queued = 0 | (phase = 0 & tile[0].life = LIVE))
    & (!close | (tile[1].life = LIVE & started(tile[1].op) & tile[1].op.open
                 & phase > 0 & phase < LAST_CLOSE))
  ==>
  var
    wire : array [tile_t] of beat_t;
    report_beat : beat_t;
    hello_now : array [tile_t] of boolean;
    settled : boolean;
    timed_out : boolean;
    intent : array [tile_t] of boolean;
  begin

    -- requests that the phase-0 decision takes from the registers
    for x : tile_t do
      intent[x] := phase = 0 & tile[x].life = LIVE
        & (tile[x].op.merge = M_HELD
           | (tile[x].op.merge = M_QUEUED & (x = 1 | tile[x].ready)));
    endfor;

    -- decode this cycle's receive registers
    for x : tile_t do
      hello_now[x] := tile[x].life != IN_RESET & tile[x].rx.kind = HELLO;
    endfor;
    settled := decode(0, tile[0].rx);
    if decode(1, tile[1].rx) then
      error "report settled at the partner";
    endif;

    -- owner link timeout on its oldest open round, where a report decoded in the
    -- same cycle wins
    timed_out := false;
    alias o : tile[0].op do
      if tile[0].life = LIVE & started(o) & o.resolved < o.due then
        if o.age = TIMEOUT & !(settled & REPORT_WINS_TIE) then
          timed_out := true;
          assert o.broken | partner_late
                 | !(reports_sent > o.resolved | tile[1].tx.kind = REPORT
                     | (tile[1].life = LIVE & started(tile[1].op)
                        & !tile[1].op.broken))
            "link timeout erased a report that was on its way";
        endif;
        if settled then resolve(o); endif;
        if timed_out then resolve(o); endif;
        assert o.resolved <= o.due "round settled ahead of its close";
        if o.resolved < o.due & o.age < TIMEOUT then
          o.age := o.age + 1;
        endif;
      elsif settled then
        error "report settled no round";
      endif;
    endalias;

    -- phase 0 decides, phase 1 captures the mask frame
    if phase = 0 then
      for i : 1..OTHER_CTRL do
        if i <= queued then
          enqueue(0, OTHER, false);
        endif;
      endfor;
      for x : tile_t do
        if tile[x].life = LIVE then
          decide(x, HELLO_BLOCKS_GRANT & hello_now[x]);
        endif;
        tile[x].other_left := OTHER_REPORTS;
      endfor;
      -- without the rule, a request of the same cycle outlives the HELLO
      for x : tile_t do
        if !HELLO_BLOCKS_GRANT & hello_now[x] & intent[x]
           & tile[x].op.merge = M_NONE then
          queue_op(tile[x].op);
          if x = 1 then
            tile[x].op.merge := M_HELD;
            enqueue(x, READY, tile[x].epoch);
          else
            tile[x].op.merge := M_GO;
            tile[x].op.epoch := tile[x].epoch;
            tile[x].op.broken := false;
            tile[x].op.due := 0;
            tile[x].op.resolved := 0;
            tile[x].op.received := 0;
            tile[x].epoch := !tile[x].epoch;
            enqueue(x, GO, tile[x].op.epoch);
          endif;
        endif;
      endfor;
    elsif phase = 1 then
      for x : tile_t do
        if tile[x].life = LIVE then
          capture(x);
        endif;
      endfor;
    endif;

    -- partner closes its read-out window at D+3 or earlier, and its report
    -- goes out in the next cycle
    no_beat(report_beat);
    alias o : tile[1].op do
      if tile[1].life = LIVE & started(o) & o.pending then
        o.pending := false;
        report_beat.kind := REPORT;
        report_beat.epoch := o.epoch;
        report_beat.index := o.sent;
        report_beat.gen := gen;
        report_beat.stale := false;
        o.sent := o.sent + 1;
        if o.sent = LEN + 1 then
          idle_op(o);
        endif;
      endif;
      if tile[1].life = LIVE & started(o) & o.open
         & (close | phase = LAST_CLOSE) then
        o.open := false;
        o.pending := true;
        if phase > CLOSE_PHASE + TIMEOUT - 3 then
          partner_late := true;
        endif;
      endif;
    endalias;

    -- transmit: HELLO right after reset, then report beats first and
    -- control beats behind them
    for x : tile_t do
      wire[x] := tile[x].tx;
      if tile[x].life = IN_RESET then
        undefine tile[x].tx;
        tile[x].tx.kind := HELLO;
        tile[x].tx.stale := false;
      elsif x = 1 & report_beat.kind = REPORT then
        tile[x].tx := report_beat;
      elsif x = 0 & other_report then
        tile[0].other_left := tile[0].other_left - 1;
        undefine tile[0].tx;
        tile[0].tx.kind := OTHER;
      elsif tile[x].fifo_count > 0 then
        tile[x].tx := tile[x].fifo[0];
        for i : 0..CTRL_DEPTH-2 do
          if i + 1 < tile[x].fifo_count then
            tile[x].fifo[i] := tile[x].fifo[i + 1];
          endif;
        endfor;
        tile[x].fifo_count := tile[x].fifo_count - 1;
        undefine tile[x].fifo[tile[x].fifo_count];
      else
        no_beat(tile[x].tx);
      endif;
    endfor;
    for x : tile_t do
      tile[other(x)].rx := wire[x];
    endfor;
    if wire[1].kind = REPORT & !wire[1].stale then
      reports_sent := reports_sent + 1;
    endif;

    -- the first cycle after reset loads HELLO, then the quiet time runs
    for x : tile_t do
      if tile[x].life = IN_RESET then
        tile[x].life := QUIET;
        tile[x].timer := QUIET_CYCLES;
      elsif tile[x].life = QUIET then
        if tile[x].timer = 1 then
          tile[x].life := LIVE;
          tile[x].timer := 0;
        else
          tile[x].timer := tile[x].timer - 1;
        endif;
      endif;
    endfor;

    -- reset at this edge
    if reset > 0 then
      resets_left := resets_left - 1;
      repush_due := true;
      tile[reset - 1].life := IN_RESET;
      tile[reset - 1].timer := 0;
      wipe(reset - 1);
      mark_stale(other(reset - 1));
    endif;

    -- the owner is finished once every round is settled
    if tile[0].life = LIVE & tile[0].op.merge = M_OVER
       & tile[0].op.resolved = LEN + 1 then
      tile[0].last_valid := true;
      tile[0].last_epoch := tile[0].op.epoch;
      idle_op(tile[0].op);
    endif;

    -- software pushes the merge again once both tiles are up and idle
    if repush_due & tile[0].life = LIVE & tile[1].life = LIVE
       & tile[0].op.merge = M_NONE & tile[1].op.merge = M_NONE then
      gen := gen + 1;
      reports_sent := 0;
      partner_late := false;
      repush_due := false;
      for x : tile_t do
        queue_op(tile[x].op);
      endfor;
    endif;

    phase := (phase + 1) % ROUND;
  end;
endruleset;

-- Deadlock: from every state both tiles can drain their queues
liveness "both queues drain"
  tile[0].life = LIVE & tile[1].life = LIVE & !repush_due
  & tile[0].op.merge = M_NONE & tile[1].op.merge = M_NONE;
