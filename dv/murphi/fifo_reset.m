-- Reset handshake of the clock-crossing FIFO, edge by edge on each side.
--
-- Each side's clock edge is one rule, so the two clocks run at any ratio and phase. A side
-- whose clock is stopped takes no edges. Every crossing bit passes a two-flop synchronizer.
-- A bit that changed since the last edge of the receiving side may be caught at this edge
-- or the next, independently of the other bits of the same synchronizer, which is what
-- metastability allows. A Gray pointer is caught as its value before or after its last
-- step. Words are abstracted to the epoch they were written in.

const
  DEPTH   : 1;
  SETTLE  : 40;   -- rounds after which the handshake must be done
  WR      : 0;
  RD      : 1;

  SYNC_REQ  : 0;
  SYNC_HOLD : 1;
  SYNC_ACK  : 2;
  SYNC_UP   : 3;

type
  side_t  : 0..1;
  ptr_t   : 0..(2 * DEPTH - 1);
  bit_t   : 0..3;
  choice_t: 0..31;         -- one catch-late choice per synchronized bit and the pointer
  word_t  : enum { EMPTY, OLD, NEW };   -- NEW: written since the last reset and the release

  sync_bit_t : record
    first  : boolean;
    second : boolean;
    changed: boolean;      -- source changed since the previous edge of this side
  end;

  sync_ptr_t : record
    first  : ptr_t;
    second : ptr_t;
    changed: boolean;
  end;

  side_state_t : record
    -- flops seen by the far side
    again    : boolean;    -- reset since the last request, one more is due
    req      : boolean;    -- asks the far side to clear its pointer
    hold     : boolean;    -- far side must stay frozen
    ack      : boolean;    -- far side's request seen, own pointer cleared
    up       : boolean;    -- released (read side only)
    ptr      : ptr_t;
    ptr_prev : ptr_t;      -- pointer value before its last change

    -- synchronizers of the far side
    sees     : array [bit_t] of sync_bit_t;
    sees_ptr : sync_ptr_t;

    in_reset : boolean;    -- reset flop of the side's own domain
    acted    : boolean;    -- ghost: the logic has sampled the reset at an edge
  end;

var
  side     : array [side_t] of side_state_t;
  mem      : array [0..DEPTH-1] of word_t;

  -- GHOSTS
  fresh    : array [side_t] of boolean;   -- released since the last reset took effect
  moved    : array [side_t] of boolean;   -- pointer moved since its last clear
  rounds   : 0..SETTLE;                  -- rounds since both resets were released
  stepped  : array [side_t] of boolean;  -- side has had an edge in the current round
  far_age  : array [side_t] of 0..3;      -- far edges since this side's reset took effect

function far(s : side_t) : side_t;
begin
  return 1 - s;
end;

function seen(s : side_t; b : bit_t) : boolean;
begin
  return side[s].sees[b].second;
end;

-- A side is released when it is out of reset, its own handshake is done, it sees no
-- handshake of the far side, and (write side only) the read side is released.
function active(s : side_t) : boolean;
begin
  return !side[s].in_reset & !side[s].again & !side[s].req & !side[s].hold
         & !seen(s, SYNC_REQ) & !seen(s, SYNC_HOLD)
         & (s = RD | seen(s, SYNC_UP));
end;

function published(s : side_t; b : bit_t) : boolean;
begin
  switch b
  case SYNC_REQ:  return side[s].req;
  case SYNC_HOLD: return side[s].hold;
  case SYNC_ACK:  return side[s].ack;
  else            return side[s].up;
  endswitch;
end;

function fill(s : side_t) : ptr_t;
begin
  if s = WR then
    return (2 * DEPTH + side[WR].ptr - side[WR].sees_ptr.second) % (2 * DEPTH);
  else
    return (2 * DEPTH + side[RD].sees_ptr.second - side[RD].ptr) % (2 * DEPTH);
  endif;
end;

function caught_late(choice : choice_t; index : 0..4) : boolean;
var rest : choice_t;
begin
  rest := choice;
  for i : 0..4 do
    if i = index then
      return rest % 2 = 1;
    endif;
    rest := rest / 2;
  endfor;
  return false;
end;

function quiet() : boolean;
begin
  return !side[WR].in_reset & !side[RD].in_reset;
end;

-- A round ends when each clock has had at least one edge, so rounds count edges of the
-- slower clock.
procedure restart_progress();
begin
  rounds := 0;
  stepped[WR] := false;
  stepped[RD] := false;
end;

procedure clear_pointer(s : side_t);
begin
  if side[s].ptr != 0 then
    assert !active(far(s)) "pointer cleared while the far side samples it";
    side[s].ptr_prev := side[s].ptr;
    side[s].ptr := 0;
  endif;
  moved[s] := false;

  -- a clear discards every word not yet read
  for i : 0..DEPTH-1 do
    if mem[i] = NEW then
      mem[i] := OLD;
    endif;
  endfor;
end;

-- Only choices that make a difference are taken: a late catch only of a bit that has
-- changed, and a push only where one can happen. The read side pops whenever it can.
function useful(s : side_t; choice : choice_t; act : boolean) : boolean;
begin
  if s = RD then
    if act != (active(RD) & fill(RD) != 0) then
      return false;
    endif;
  elsif act & !(active(WR) & fill(WR) < DEPTH) then
    return false;
  endif;
  if (choice % 2 = 1 & !side[s].sees[SYNC_REQ].changed)
     | ((choice / 2) % 2 = 1 & !side[s].sees[SYNC_HOLD].changed)
     | ((choice / 4) % 2 = 1 & !side[s].sees[SYNC_ACK].changed)
     | ((choice / 8) % 2 = 1 & (side[s].in_reset | !side[s].sees[SYNC_UP].changed))
     | ((choice / 16) % 2 = 1 & (!active(s) | !side[s].sees_ptr.changed)) then
    return false;
  endif;
  return true;
end;

-- CLOCK EDGE OF ONE SIDE
ruleset s : side_t; choice : choice_t; act : boolean; reset : boolean do
  rule "clock edge"
    useful(s, choice, act)
  ==>
  var
    f           : side_t;
    rst         : boolean;
    was_active  : boolean;
    seen_req    : boolean;
    seen_ack    : boolean;
    next_again  : boolean;
    rise        : boolean;
    next_req    : boolean;
    next_hold   : boolean;
    next_up     : boolean;
    clear_own   : boolean;
    clear_resp  : boolean;
    src         : boolean;
    src_ptr     : ptr_t;
    late        : boolean;
    slot        : 0..DEPTH-1;
    old_out     : array [bit_t] of boolean;
    old_ptr     : ptr_t;
  begin
    f := far(s);
    old_ptr := side[s].ptr;
    rst := side[s].in_reset;
    was_active := active(s);
    seen_req := seen(s, SYNC_REQ);
    seen_ack := seen(s, SYNC_ACK);

    -- The reset takes effect at the first edge that samples the reset flop.
    if rst & !side[s].acted then
      fresh[WR] := false;
      fresh[RD] := false;
      for i : 0..DEPTH-1 do
        if mem[i] = NEW then
          mem[i] := OLD;
        endif;
      endfor;
      far_age[s] := 0;
    endif;

    -- handshake flops
    -- A reset never cuts a request short. The request rises only out of reset once the
    -- acknowledge of the previous one has fallen, and falls only once acknowledged. A reset
    -- asks for one more request after the current one.
    rise       := !rst & side[s].again & !side[s].req & !seen_ack;
    clear_own  := side[s].req & seen_ack;
    clear_resp := seen_req;
    next_again := rst | (side[s].again & !rise);
    next_req   := rise | (side[s].req & !seen_ack);
    next_hold  := rst | (side[s].hold & (side[s].again | side[s].req | seen_ack));
    next_up    := s = RD & !rst & was_active;

    -- data
    if was_active & act then
      slot := side[s].ptr % DEPTH;
      if s = WR then
        if fill(WR) < DEPTH then
          assert mem[slot] != NEW "unread word overwritten";
          mem[slot] := fresh[WR] ? NEW : OLD;
          side[s].ptr_prev := side[s].ptr;
          side[s].ptr := (side[s].ptr + 1) % (2 * DEPTH);
          moved[s] := true;
        endif;
      else
        if fill(RD) != 0 then
          assert mem[slot] != EMPTY "word read that was never written";
          if fresh[RD] then
            assert mem[slot] = NEW "word written before a reset read after the release";
          endif;
          mem[slot] := EMPTY;
          side[s].ptr_prev := side[s].ptr;
          side[s].ptr := (side[s].ptr + 1) % (2 * DEPTH);
          moved[s] := true;
        endif;
      endif;
    endif;

    if clear_own | clear_resp then
      clear_pointer(s);
    endif;

    -- Handshake synchronizers run through a reset, so that each acknowledge stays a delayed
    -- copy of the far request. Only the release flag's is held in reset.
    for b : bit_t do
      src := published(f, b);
      late := caught_late(choice, b);
      if rst & b = SYNC_UP then
        side[s].sees[b].first := false;
        side[s].sees[b].second := false;
      else
        side[s].sees[b].second := side[s].sees[b].first;
        side[s].sees[b].first := late ? !src : src;
      endif;
      side[s].sees[b].changed := false;
    endfor;

    -- pointer synchronizer, held while not released
    src_ptr := side[f].ptr;
    late := caught_late(choice, 4);
    if !was_active then
      side[s].sees_ptr.first := 0;
      side[s].sees_ptr.second := 0;
    else
      side[s].sees_ptr.second := side[s].sees_ptr.first;
      side[s].sees_ptr.first := late ? side[f].ptr_prev : src_ptr;
    endif;
    side[s].sees_ptr.changed := false;

    for b : bit_t do
      old_out[b] := published(s, b);
    endfor;

    side[s].again := next_again;
    side[s].req := next_req;
    side[s].hold := next_hold;
    side[s].ack := seen_req;
    side[s].up := next_up;
    if reset != side[s].in_reset then
      restart_progress();
    endif;
    side[s].in_reset := reset;
    side[s].acted := rst;

    -- Only the changes of the far side's last edge can meet the next edge of this side.
    for b : bit_t do
      side[f].sees[b].changed := published(s, b) != old_out[b];
    endfor;
    side[f].sees_ptr.changed := side[s].ptr != old_ptr;

    -- release
    if !was_active & active(s) then
      assert !moved[WR] & !moved[RD] "released while a pointer is from before the reset";
      assert s = WR | (side[WR].ptr = 0 & !active(WR)) "read side released after the write side";
      fresh[s] := true;
    endif;

    -- ghost counters
    if quiet() & rounds < SETTLE then
      stepped[s] := true;
      if stepped[f] then
        rounds := rounds + 1;
        stepped[WR] := false;
        stepped[RD] := false;
      endif;
    endif;
    if far_age[f] < 3 then
      far_age[f] := far_age[f] + 1;
    endif;
  end;
endruleset;

-- Both sides start in reset with the pointers and the requests anywhere, and with every
-- synchronizer flushed.
ruleset write_start : ptr_t; read_start : ptr_t; write_req : boolean; read_req : boolean do
  startstate "power-up"
  begin
    for s : side_t do
      side[s].req := false;
      side[s].hold := false;
      side[s].again := false;
      side[s].ack := false;
      side[s].up := false;
      side[s].in_reset := true;
      side[s].acted := true;
      for b : bit_t do
        side[s].sees[b].first := false;
        side[s].sees[b].second := false;
        side[s].sees[b].changed := false;
      endfor;
      side[s].sees_ptr.first := 0;
      side[s].sees_ptr.second := 0;
      fresh[s] := false;
      moved[s] := true;
      stepped[s] := false;
      far_age[s] := 0;
    endfor;
    rounds := 0;
    side[WR].req := write_req;
    side[RD].req := read_req;
    side[WR].ptr := write_start;
    side[WR].ptr_prev := (write_start + 2 * DEPTH - 1) % (2 * DEPTH);
    side[RD].ptr := read_start;
    side[RD].ptr_prev := (read_start + 2 * DEPTH - 1) % (2 * DEPTH);
    side[WR].sees_ptr.changed := false;
    side[RD].sees_ptr.changed := false;
    for i : 0..DEPTH-1 do
      mem[i] := OLD;
    endfor;
  end;
endruleset;

-- PROPERTIES
invariant "a side in reset is seen by the far side within three far edges"
  forall s : side_t do
    (side[s].acted & side[s].in_reset & far_age[s] = 3) -> !active(far(s))
  endforall;

invariant "a reset side is not released before the far clock has had three edges"
  forall s : side_t do
    far_age[s] < 3 -> !active(s)
  endforall;

invariant "the handshake is done within SETTLE rounds"
  rounds = SETTLE -> (active(WR) & active(RD));
