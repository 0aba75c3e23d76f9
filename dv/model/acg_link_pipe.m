const
  SEQ_N: 8;
  REPLAY_FLITS: 3;
  NAK_N: 4;
  DATA_N: 16;

type
  seq_t: 0..SEQ_N-1;
  count_t: 0..REPLAY_FLITS;
  slot_t: 0..REPLAY_FLITS-1;
  beat_idx_t: 0..1;
  nak_t: 0..NAK_N-1;
  data_t: 0..DATA_N-1;

  -- data is a ghost: the flit number with one wrap bit above the sequence number
  beat_t: record
    valid: boolean;
    seq: seq_t;
    beat: beat_idx_t;
    data: data_t;
  end;

  flit_t: record
    valid: boolean;
    bad: boolean;
    seq: seq_t;
    data: data_t;
  end;

var
  -- transmit side
  next_seq: seq_t;
  fresh: data_t;
  unacked: count_t;
  base_slot: slot_t;
  write_slot: slot_t;
  mid_flit: boolean;
  mem: array[slot_t] of array[beat_idx_t] of data_t;
  owned: array[slot_t] of boolean;
  nak_seen: nak_t;
  replay_pending: boolean;
  replay_on: boolean;
  replay_slot: slot_t;
  replay_beat: beat_idx_t;
  replay_left: count_t;
  replay_seq: seq_t;
  read_valid: boolean;
  read_slot: slot_t;
  read_beat: beat_idx_t;
  read_seq: seq_t;
  stamp: beat_t;
  crc_1: beat_t;
  crc_2: beat_t;
  out: beat_t;
  dropping: boolean;

  -- receive side
  hold: flit_t;
  rx_crc_1: flit_t;
  rx_crc_2: flit_t;
  expected: seq_t;
  expect_data: data_t;
  nak: nak_t;
  nak_out: boolean;

procedure clear_beat(var b: beat_t);
begin
  undefine b;
  b.valid := false;
end;

procedure clear_flit(var f: flit_t);
begin
  undefine f;
  f.valid := false;
end;

function base_seq(): seq_t;
begin
  -- a flit whose beat 1 is not yet written already counts as unacked
  return (next_seq + (mid_flit ? 1 : 0) + SEQ_N - unacked) % SEQ_N;
end;

-- both timers exceed the round trip, so they expire only with nothing in the pipelines
function pipes_empty(): boolean;
begin
  return !read_valid & !stamp.valid & !crc_1.valid & !crc_2.valid & !out.valid & !hold.valid &
    !rx_crc_1.valid & !rx_crc_2.valid;
end;

-- receive stage: crc result known, commit or drop
procedure commit(f: flit_t);
var dist: seq_t;
begin
  if f.valid & !f.bad then
    dist := (f.seq + SEQ_N - expected) % SEQ_N;
    if dist = 0 then
      assert f.data = expect_data "committed flit is not the next one sent";
      expected := (expected + 1) % SEQ_N;
      expect_data := (expect_data + 1) % DATA_N;
      nak_out := false;
    elsif dist >= SEQ_N - REPLAY_FLITS then
      -- duplicate, ack owed
    else
      assert dist < REPLAY_FLITS "flit beyond the replay window";
      if !nak_out then
        nak := (nak + 1) % NAK_N;
        nak_out := true;
      end;
    end;
  end;
end;

-- acks free entries; the replay keeps running over freed entries, which are not rewritten
procedure take_ack();
var freed: count_t;
begin
  freed := (expected + SEQ_N - base_seq()) % SEQ_N;
  assert freed <= unacked "ack of a flit never sent";
  for i: 0..REPLAY_FLITS-1 do
    if i < freed then
      owned[(base_slot + i) % REPLAY_FLITS] := false;
    end;
  end;
  base_slot := (base_slot + freed) % REPLAY_FLITS;
  unacked := unacked - freed;
end;

startstate
  next_seq := 0;
  fresh := 0;
  unacked := 0;
  base_slot := 0;
  write_slot := 0;
  mid_flit := false;
  undefine mem;
  for i: slot_t do
    owned[i] := false;
  end;
  nak_seen := 0;
  replay_pending := false;
  replay_on := false;
  undefine replay_slot;
  undefine replay_beat;
  undefine replay_left;
  undefine replay_seq;
  read_valid := false;
  undefine read_slot;
  undefine read_beat;
  undefine read_seq;
  clear_beat(stamp);
  clear_beat(crc_1);
  clear_beat(crc_2);
  clear_beat(out);
  dropping := false;
  clear_flit(hold);
  clear_flit(rx_crc_1);
  clear_flit(rx_crc_2);
  expected := 0;
  expect_data := 0;
  nak := 0;
  nak_out := false;
end;

-- one firing is one clock cycle, with these inputs:
--   pay_valid: the packer offers a beat
--   tx_ready: the pcs takes the output beat
--   channel: 0 clean, 1 crc error on this flit, 2 flit lost (applied at beat 0)
--   reverse: 0 nothing, 1 ack arrives, 2 ack and nak arrive, 3 nak repeat timer at the receiver
--   timeout: replay timeout expires
ruleset pay_valid: boolean; tx_ready: boolean; channel: 0..2; reverse: 0..3; timeout: boolean do
  -- input combinations that change nothing are left out
  rule "cycle"
    (!tx_ready | out.valid) &
    (reverse != 1 | expected != base_seq()) &
    (reverse != 2 | nak != nak_seen) &
    (channel = 0 | out.valid & tx_ready & out.beat = 0) &
    (!timeout | unacked > 0 & !replay_on & !replay_pending & pipes_empty()) &
    (reverse != 3 | nak_out & pipes_empty())
  ==>
  var advance: boolean;
  var sent: beat_t;
  var pay_ready: boolean;
  var write: boolean;
  var read: boolean;
  var next_stamp: beat_t;
  var fresh_flit: flit_t;
  begin
    advance := !out.valid | tx_ready;

    -- channel
    clear_beat(sent);
    if out.valid & tx_ready then
      sent := out;
      if out.beat = 0 then
        dropping := channel = 2;
      end;
      if dropping then
        clear_beat(sent);
      end;
    end;

    -- receive: commit, crc stages, beat hold
    commit(rx_crc_2);
    rx_crc_2 := rx_crc_1;
    clear_flit(rx_crc_1);
    if sent.valid then
      if sent.beat = 0 then
        assert !hold.valid "second beat 0 before beat 1";
        hold.valid := true;
        hold.bad := channel = 1;
        hold.seq := sent.seq;
        hold.data := sent.data;
      else
        assert hold.valid & hold.seq = sent.seq & hold.data = sent.data "beat 1 of another flit";
        rx_crc_1 := hold;
        clear_flit(hold);
      end;
    end;

    -- reverse path
    if reverse = 3 then
      nak := (nak + 1) % NAK_N;
    end;
    if reverse = 1 | reverse = 2 then
      take_ack();
    end;
    if reverse = 2 & nak != nak_seen then
      nak_seen := nak;
      if unacked > 0 then
        replay_pending := true;
      end;
    end;
    if timeout then
      replay_pending := true;
    end;

    -- replay start or restart at a flit boundary
    if replay_pending & !mid_flit & (!replay_on | replay_beat = 0) then
      replay_pending := false;
      if unacked > 0 then
        replay_on := true;
        replay_slot := base_slot;
        replay_beat := 0;
        replay_left := unacked;
        replay_seq := base_seq();
      else
        replay_on := false;
        undefine replay_slot;
        undefine replay_beat;
        undefine replay_left;
        undefine replay_seq;
      end;
    end;

    -- transmit stages move together
    pay_ready := advance & !read_valid &
      (mid_flit | !replay_on & !replay_pending & unacked < REPLAY_FLITS);
    write := pay_valid & pay_ready;
    read := advance & replay_on;
    assert !(write & read) "replay buffer read and written in one cycle";

    if advance then
      out := crc_2;
      crc_2 := crc_1;
      crc_1 := stamp;
      clear_beat(next_stamp);
      if read_valid then
        next_stamp.valid := true;
        next_stamp.seq := read_seq;
        next_stamp.beat := read_beat;
        next_stamp.data := mem[read_slot][read_beat];
        assert next_stamp.data % SEQ_N = read_seq "replayed beat is not the one sent";
      elsif write then
        next_stamp.valid := true;
        next_stamp.seq := next_seq;
        next_stamp.beat := mid_flit ? 1 : 0;
        next_stamp.data := fresh;
      end;
      stamp := next_stamp;
    end;

    -- replay buffer write
    if write then
      if !mid_flit then
        assert !owned[write_slot] "fresh flit overwrites an unacked entry";
        owned[write_slot] := true;
        mem[write_slot][0] := fresh;
        undefine mem[write_slot][1];
        unacked := unacked + 1;
        mid_flit := true;
      else
        mem[write_slot][1] := fresh;
        mid_flit := false;
        write_slot := (write_slot + 1) % REPLAY_FLITS;
        next_seq := (next_seq + 1) % SEQ_N;
        fresh := (fresh + 1) % DATA_N;
      end;
    end;

    -- replay buffer read, held and repeated while stalled
    if advance then
      read_valid := read;
      if read then
        read_slot := replay_slot;
        read_beat := replay_beat;
        read_seq := replay_seq;
        if replay_beat = 0 then
          replay_beat := 1;
        else
          replay_beat := 0;
          replay_slot := (replay_slot + 1) % REPLAY_FLITS;
          replay_seq := (replay_seq + 1) % SEQ_N;
          replay_left := replay_left - 1;
          if replay_left = 0 then
            replay_on := false;
            undefine replay_slot;
            undefine replay_beat;
            undefine replay_left;
            undefine replay_seq;
          end;
        end;
      else
        undefine read_slot;
        undefine read_beat;
        undefine read_seq;
      end;
    end;
  end;
end;

-- properties
invariant "entries owned exactly by unacked flits"
  forall i: 0..REPLAY_FLITS-1 do
    owned[(base_slot + i) % REPLAY_FLITS] = (i < unacked)
  end;

invariant "write pointer follows the unacked entries"
  write_slot = (base_slot + unacked - (mid_flit ? 1 : 0)) % REPLAY_FLITS;

invariant "owned entries hold the flit of their sequence number"
  forall i: 0..REPLAY_FLITS-1 do
    i < unacked -> mem[(base_slot + i) % REPLAY_FLITS][0] % SEQ_N = (base_seq() + i) % SEQ_N
  end;

liveness "every flit sent can be delivered and acked"
  unacked = 0 & !mid_flit & !replay_on & !replay_pending & pipes_empty();
