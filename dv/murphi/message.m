-- Retransmission message model

const
  SEQ_SIZE: 8;      -- 3-bit sequence space
  RING: 2;          -- ring bytes
  WND: 2;           -- largest peer window
  DATA_CHAN: 1;     -- segments the data channel holds
  ACK_CHAN: 2;      -- ACKs the ACK channel holds
  LIFETIME: 2;      -- bytes a segment may fall behind SND.UNA and stay in the network

type
  seq_t: 0..SEQ_SIZE-1;
  byte_t: scalarset(2);  -- bytes are only compared, so their values are symmetric
  wnd_t: 0..WND;
  data_slot_t: 0..DATA_CHAN-1;
  ack_slot_t: 0..ACK_CHAN-1;
  segment_t: record
    valid: boolean;
    seq: seq_t;
    data: byte_t;
  end;
  ack_t: record
    valid: boolean;
    ack: seq_t;
    wnd: wnd_t;
  end;

var
  una: seq_t;
  nxt: seq_t;
  wnd: wnd_t;                           -- SND.WND, the peer's last accepted window
  dup: 0..3;
  go_back: boolean;
  go_back_end: seq_t;                   -- E, SND.NXT at the expiry
  ptr: seq_t;                           -- resend point, read as max(ptr, SND.UNA)
  fast_pending: boolean;                -- third duplicate ACK taken, segment not built yet
  recovering: boolean;
  recover: seq_t;                       -- recovery point, SND.NXT at the fast retransmit
  fast_in_recovery: 0..2;               -- fast retransmits built in this recovery
  ring: array [0..RING-1] of byte_t;
  committed: array [seq_t] of byte_t;   -- bytes as first committed
  rcv_nxt: seq_t;
  data_chan: array [data_slot_t] of segment_t;
  ack_chan: array [ack_slot_t] of ack_t;

function dist(a: seq_t; b: seq_t): 0..SEQ_SIZE-1;
begin
  return (a - b + SEQ_SIZE) % SEQ_SIZE;
end;

function next_seq(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_SIZE;
end;

-- Offset of a from SND.UNA inside the flight, or above it when a is older
function flight_offset(a: seq_t): 0..SEQ_SIZE-1;
begin
  return dist(a, una);
end;

procedure send_data(s: seq_t; d: byte_t);
begin
  for i: data_slot_t do
    if !data_chan[i].valid then
      data_chan[i].valid := true;
      data_chan[i].seq := s;
      data_chan[i].data := d;
      return;
    endif;
  endfor;
  -- a full channel loses the segment
end;

procedure send_ack(a: seq_t; w: wnd_t);
begin
  for i: ack_slot_t do
    if !ack_chan[i].valid then
      ack_chan[i].valid := true;
      ack_chan[i].ack := a;
      ack_chan[i].wnd := w;
      return;
    endif;
  endfor;
end;

-- Send one resent byte; it must lie inside [SND.UNA, SND.UNA + SND.WND)
procedure resend(s: seq_t);
begin
  assert flight_offset(s) < dist(nxt, una) "resent byte inside the flight";
  assert flight_offset(s) < wnd "resent data never passes SND.UNA + SND.WND";
  send_data(s, ring[s % RING]);
end;

-- Segments and ACKs leave the network once they fall more than LIFETIME
-- bytes behind SND.UNA. This stands for a segment lifetime shorter than the
-- time to wrap the sequence space; anything younger stays and can arrive
-- late. Ages are taken from the old SND.UNA, where behind (1 to LIFETIME)
-- and ahead (up to WND) cannot be confused.
procedure age_channels(old: seq_t; advance: seq_t);
begin
  for i: data_slot_t do
    if data_chan[i].valid & dist(old, data_chan[i].seq) >= 1
       & dist(old, data_chan[i].seq) <= LIFETIME
       & dist(old, data_chan[i].seq) + advance > LIFETIME then
      data_chan[i].valid := false;
      undefine data_chan[i].seq;
      undefine data_chan[i].data;
    endif;
  endfor;
  for i: ack_slot_t do
    if ack_chan[i].valid & dist(old, ack_chan[i].ack) >= 1
       & dist(old, ack_chan[i].ack) <= LIFETIME
       & dist(old, ack_chan[i].ack) + advance > LIFETIME then
      ack_chan[i].valid := false;
      undefine ack_chan[i].ack;
      undefine ack_chan[i].wnd;
    endif;
  endfor;
end;

-- Forget acknowledged bytes, so idle state does not multiply the states
procedure release(from: seq_t; upto: seq_t);
var s: seq_t;
begin
  s := from;
  while s != upto do
    undefine committed[s];
    undefine ring[s % RING];
    s := next_seq(s);
  endwhile;
end;

procedure end_go_back();
begin
  go_back := false;
  undefine go_back_end;
  undefine ptr;
end;

procedure end_recovery();
begin
  recovering := false;
  undefine recover;
  fast_in_recovery := 0;
end;

startstate
begin
  una := 0;
  nxt := 0;
  wnd := WND;
  dup := 0;
  go_back := false;
  undefine go_back_end;
  undefine ptr;
  fast_pending := false;
  recovering := false;
  undefine recover;
  fast_in_recovery := 0;
  undefine ring;
  undefine committed;
  rcv_nxt := 0;
  for i: data_slot_t do
    data_chan[i].valid := false;
    undefine data_chan[i].seq;
    undefine data_chan[i].data;
  endfor;
  for i: ack_slot_t do
    ack_chan[i].valid := false;
    undefine ack_chan[i].ack;
    undefine ack_chan[i].wnd;
  endfor;
end;

-- Commit an order of one byte inside the credit, RE - SND.NXT
ruleset d: byte_t do
  rule "commit"
    dist(nxt, una) < wnd & dist(nxt, una) < RING
  ==>
  begin
    ring[nxt % RING] := d;
    committed[nxt] := d;
    send_data(nxt, d);
    nxt := next_seq(nxt);
  end;

  -- an aborted frame leaves its byte beyond SND.NXT in the ring
  rule "abort"
    dist(nxt, una) < RING
  ==>
  begin
    ring[nxt % RING] := d;
  end;
end;

-- An expiry records E = SND.NXT and resends from SND.UNA; a second one starts again
rule "rto"
  una != nxt & wnd > 0
==>
begin
  go_back := true;
  go_back_end := nxt;
  ptr := una;
end;

-- An expiry with a zero window sends a probe, which the peer answers with its window
ruleset w: wnd_t do
  rule "zero-window probe"
    una != nxt & wnd = 0
  ==>
  begin
    send_ack(rcv_nxt, w);
  end;
end;

-- Build the next go-back segment, ending at min(E, SND.UNA + SND.WND)
rule "go-back segment"
  go_back
==>
var from: seq_t;
begin
  if flight_offset(ptr) > dist(nxt, una) then
    from := una;
  else
    from := ptr;
  endif;
  if flight_offset(from) < flight_offset(go_back_end) & flight_offset(from) < wnd then
    resend(from);
    ptr := next_seq(from);
    if ptr = go_back_end then
      end_go_back();
    endif;
  else
    -- the window or an ACK ends the go-back; the next expiry tries again
    end_go_back();
  endif;
end;

-- Build the fast retransmit segment at SND.UNA, cut by the window like a go-back
rule "fast retransmit segment"
  fast_pending
==>
begin
  fast_pending := false;
  if una != nxt & wnd > 0 then
    assert fast_in_recovery = 0 "one fast retransmit per recovery";
    if recovering then
      fast_in_recovery := fast_in_recovery + 1;
    endif;
    resend(una);
  endif;
end;

ruleset i: data_slot_t do
  -- The receiver's ACK advertises a closed or a full window, so it can shrink
  ruleset open: 0..1 do
    rule "receiver takes a data segment"
      data_chan[i].valid
    ==>
    begin
      if data_chan[i].seq = rcv_nxt then
        assert data_chan[i].data = committed[rcv_nxt] "delivered byte equals committed byte";
        rcv_nxt := next_seq(rcv_nxt);
      endif;
      send_ack(rcv_nxt, open * WND);
      data_chan[i].valid := false;
      undefine data_chan[i].seq;
      undefine data_chan[i].data;
    end;
  end;

  rule "lose data"
    data_chan[i].valid
  ==>
  begin
    data_chan[i].valid := false;
    undefine data_chan[i].seq;
    undefine data_chan[i].data;
  end;

  rule "duplicate data"
    data_chan[i].valid
  ==>
  begin
    send_data(data_chan[i].seq, data_chan[i].data);
  end;
end;

ruleset i: ack_slot_t do
  rule "sender takes an ACK"
    ack_chan[i].valid
  ==>
  var a: seq_t;
      w: wnd_t;
      old: seq_t;
  begin
    a := ack_chan[i].ack;
    w := ack_chan[i].wnd;
    ack_chan[i].valid := false;
    undefine ack_chan[i].ack;
    undefine ack_chan[i].wnd;
    if flight_offset(a) <= dist(nxt, una) then
      if a != una then
        -- SND.UNA < SEG.ACK <= SND.NXT: advance, take the window, clear the count
        old := una;
        release(una, a);
        una := a;
        wnd := w;
        dup := 0;
        if go_back then
          if flight_offset(go_back_end) = 0 | flight_offset(go_back_end) > dist(nxt, una) then
            end_go_back();
          endif;
        endif;
        if recovering & dist(una, old) >= dist(recover, old) then
          end_recovery();
        endif;
        age_channels(old, dist(una, old));
      elsif w = wnd & una != nxt then
        -- a duplicate ACK; the third one starts a fast retransmit outside recovery
        if dup < 3 then
          dup := dup + 1;
          if dup = 3 & !recovering then
            recovering := true;
            recover := nxt;
            if !go_back then
              fast_pending := true;
            endif;
          endif;
        endif;
      else
        wnd := w;
      endif;
    endif;
  end;

  rule "lose ack"
    ack_chan[i].valid
  ==>
  begin
    ack_chan[i].valid := false;
    undefine ack_chan[i].ack;
    undefine ack_chan[i].wnd;
  end;

  rule "duplicate ack"
    ack_chan[i].valid
  ==>
  begin
    send_ack(ack_chan[i].ack, ack_chan[i].wnd);
  end;
end;
invariant "SND.UNA <= SND.NXT <= SND.UNA + largest window"
  dist(nxt, una) <= WND;

invariant "receiver between SND.UNA and SND.NXT"
  dist(rcv_nxt, una) <= dist(nxt, una);

invariant "recovery point between SND.UNA and SND.NXT in recovery"
  recovering -> flight_offset(recover) <= dist(nxt, una);

invariant "ring holds every unacknowledged byte as committed"
  forall k: 0..RING-1 do
    k < dist(nxt, una) -> ring[(una + k) % RING] = committed[(una + k) % SEQ_SIZE]
  end;
