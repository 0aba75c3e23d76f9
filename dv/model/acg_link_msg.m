const
  SEQ_N: 8;
  REPLAY_FLITS: 3;
  CHAN_CAP: 2;
  NAK_N: 4;
  EPOCH_N: 3;
  GRANT: 1;
  CUM_N: 2;
  REPLAY_LIMIT: 2;
  DATA_N: 16;
  AGE_N: 3;
  QUIET_TIME: 1;
  RESETS: 2;
  WIDTH_CHANGES: 1;
  TRAFFIC: 1;

  X1: 1;
  X4: 3;

type
  side_t: 0..1;
  seq_t: 0..SEQ_N-1;
  count_t: 0..REPLAY_FLITS;
  slot_t: 0..REPLAY_FLITS-1;
  nak_t: 0..NAK_N-1;
  epoch_t: 0..EPOCH_N-1;
  cum_t: 0..CUM_N-1;
  credit_t: 0..GRANT;
  width_t: 0..X4;
  lanes_t: X1..X4;
  data_t: 0..DATA_N-1;
  age_t: 0..AGE_N-1;
  kind_t: enum { PAYLOAD, CONTROL, INIT };
  state_t: enum { LINK_INIT, LINK_UP };

  -- ghost fields: data, age (sender sessions since sent), old (in flight at a reset)
  msg_t: record
    kind: kind_t;
    seq: seq_t;
    ack: seq_t;
    nak: nak_t;
    cum: cum_t;
    epoch: epoch_t;
    peer_epoch: epoch_t;
    target: width_t;
    mask: width_t;
    pending: boolean;
    uses_credit: boolean;
    data: data_t;
    age: age_t;
    old: boolean;
  end;


  entry_t: record
    data: data_t;
    uses_credit: boolean;
  end;

  chan_t: record
    count: 0..CHAN_CAP;
    msg: array[0..CHAN_CAP-1] of msg_t;
  end;

  node_t: record
    state: state_t;
    quiet: boolean;
    epoch: epoch_t;
    rec_epoch: epoch_t;

    -- transmit
    next: seq_t;
    unacked: count_t;
    base_slot: slot_t;
    buf: array[slot_t] of entry_t;
    replaying: boolean;
    replay_ofs: count_t;
    nak_seen: nak_t;
    replays: 0..REPLAY_LIMIT-1;
    fresh: data_t;
    credit: credit_t;
    last_cum: cum_t;

    -- receive
    expected: seq_t;
    expect_data: data_t;
    nak: nak_t;
    nak_out: boolean;
    ack_owed: boolean;
    held: 0..GRANT;
    cum: cum_t;
    credit_owed: boolean;
    answer_owed: boolean;

    -- lanes
    cur: width_t;
    target: width_t;
    peer_target: width_t;
    req: boolean;
    req_mask: width_t;
    pcs_ack: boolean;
    idle: boolean;

    peer_age: age_t;
  end;

var
  node: array[side_t] of node_t;
  chan: array[side_t] of chan_t;
  lanes: lanes_t;
  resets_left: 0..RESETS;

function other(s: side_t): side_t;
begin
  return 1 - s;
end;

function inc_epoch(e: epoch_t): epoch_t;
begin
  if e = EPOCH_N - 1 then
    return 1;
  end;
  return e + 1;
end;

function older(a: age_t): age_t;
begin
  if a = AGE_N - 1 then
    return a;
  end;
  return a + 1;
end;

function any_old(s: side_t): boolean;
begin
  for i: 0..CHAN_CAP-1 do
    if i < chan[s].count then
      if chan[s].msg[i].old then
        return true;
      end;
    end;
  end;
  return false;
end;

function base_seq(s: side_t): seq_t;
begin
  return (node[s].next + SEQ_N - node[s].unacked) % SEQ_N;
end;

-- channel
procedure push(s: side_t; m: msg_t);
var msg: msg_t;
begin
  msg := m;
  msg.old := QUIET_TIME = 1 & any_old(other(s));
  assert chan[s].count < CHAN_CAP "channel overflow";
  chan[s].msg[chan[s].count] := msg;
  chan[s].count := chan[s].count + 1;
end;

procedure remove(s: side_t; i: 0..CHAN_CAP-1);
begin
  for j: 0..CHAN_CAP-1 do
    if j >= i & j + 1 < chan[s].count then
      chan[s].msg[j] := chan[s].msg[j + 1];
    end;
  end;
  chan[s].count := chan[s].count - 1;
  undefine chan[s].msg[chan[s].count];
end;

-- link state
procedure clear_link(s: side_t);
begin
  alias n: node[s] do
    undefine n.next;
    undefine n.unacked;
    undefine n.base_slot;
    undefine n.buf;
    n.replaying := false;
    undefine n.replay_ofs;
    undefine n.nak_seen;
    undefine n.replays;
    undefine n.fresh;
    n.credit := 0;
    undefine n.last_cum;
    undefine n.expected;
    undefine n.expect_data;
    undefine n.nak;
    n.nak_out := false;
    n.ack_owed := false;
    undefine n.cum;
    n.credit_owed := false;
    n.answer_owed := false;
    n.peer_target := 0;
    undefine n.peer_age;
  end;
end;

-- ghost: s starts a new session
procedure new_session(s: side_t);
var p: side_t;
begin
  p := other(s);
  for i: 0..CHAN_CAP-1 do
    if i < chan[s].count then
      chan[s].msg[i].age := older(chan[s].msg[i].age);
    end;
  end;
  if node[p].state = LINK_UP then
    node[p].peer_age := older(node[p].peer_age);
  end;
end;

procedure go_up(s: side_t; age: age_t);
begin
  alias n: node[s] do
    assert n.held = 0 "link up while granules of the old epoch are held";
    n.state := LINK_UP;
    n.next := 0;
    n.unacked := 0;
    n.base_slot := 0;
    n.replaying := false;
    n.nak_seen := 0;
    n.replays := 0;
    n.fresh := 0;
    n.credit := GRANT;
    n.last_cum := 0;
    n.expected := 0;
    n.expect_data := 0;
    n.nak := 0;
    n.nak_out := false;
    n.ack_owed := false;
    n.cum := 0;
    n.credit_owed := false;
    n.answer_owed := false;
    n.peer_target := 0;
    n.peer_age := age;
  end;
end;

procedure leave_up(s: side_t);
begin
  new_session(s);
  alias n: node[s] do
    n.state := LINK_INIT;
    n.epoch := inc_epoch(n.epoch);
    clear_link(s);
    if !n.req then
      n.target := n.cur;
    end;
  end;
end;

procedure reset(s: side_t);
begin
  new_session(s);
  if QUIET_TIME = 1 then
    for o: side_t do
      for i: 0..CHAN_CAP-1 do
        if i < chan[o].count then
          chan[o].msg[i].old := true;
        end;
      end;
    end;
  end;
  alias n: node[s] do
    n.state := LINK_INIT;
    n.quiet := QUIET_TIME = 1;
    n.epoch := 0;
    n.rec_epoch := 0;
    clear_link(s);
    n.held := 0;
    n.cur := 0;
    n.target := 0;
    n.req := false;
    undefine n.req_mask;
    n.pcs_ack := false;
    n.idle := false;
  end;
end;

procedure start_replay(s: side_t);
begin
  alias n: node[s] do
    if n.replays = REPLAY_LIMIT - 1 then
      leave_up(s);
    else
      n.replays := n.replays + 1;
      n.replaying := true;
      n.replay_ofs := 0;
    end;
  end;
end;

-- flit fields
procedure stamp(s: side_t; var m: msg_t);
begin
  alias n: node[s] do
    m.epoch := n.epoch;
    m.peer_epoch := n.rec_epoch;
    m.age := 0;
    m.old := false;
    if m.kind = INIT then
      if n.req & n.req_mask != 0 then
        m.mask := n.req_mask;
        m.pending := true;
      else
        m.mask := n.cur;
        m.pending := false;
      end;
    else
      m.ack := (n.expected + SEQ_N - 1) % SEQ_N;
      m.nak := n.nak;
      m.cum := n.cum;
      m.target := n.target;
      n.ack_owed := false;
      n.answer_owed := false;
      if m.kind = PAYLOAD then
        n.credit_owed := false;
      end;
    end;
  end;
end;

function can_send_payload(s: side_t): boolean;
begin
  return node[s].state = LINK_UP & node[s].cur != 0 & !node[s].req & !node[s].idle;
end;

procedure adopt_epoch(s: side_t; m: msg_t);
begin
  alias n: node[s] do
    if n.epoch = 0 then
      if m.peer_epoch = 0 then
        n.epoch := 1;
      else
        n.epoch := inc_epoch(m.peer_epoch);
      end;
    end;
  end;
end;

function echoes(s: side_t; epoch: epoch_t; peer_epoch: epoch_t): boolean;
begin
  return node[s].rec_epoch != 0 & epoch = node[s].rec_epoch & node[s].epoch != 0 &
    peer_epoch = node[s].epoch;
end;

procedure receive(s: side_t; m: msg_t);
var freed: count_t;
var dist: seq_t;
begin
  alias n: node[s] do
    if n.quiet then
      return;
    end;

    -- init flits
    if m.kind = INIT then
      if n.state = LINK_UP then
        if m.epoch = n.rec_epoch then
          n.answer_owed := true;
          return;
        end;
        leave_up(s);
      end;
      adopt_epoch(s, m);
      if m.epoch != 0 then
        n.rec_epoch := m.epoch;
      end;
      if n.cur = 0 & !n.req then
        n.req := true;
        if m.mask = 0 then
          n.req_mask := X4;
        else
          n.req_mask := m.mask;
        end;
      end;
      if echoes(s, m.epoch, m.peer_epoch) then
        go_up(s, m.age);
      end;
      return;
    end;

    -- payload and control flits
    if n.state = LINK_INIT then
      adopt_epoch(s, m);
      if echoes(s, m.epoch, m.peer_epoch) then
        go_up(s, m.age);
      else
        return;
      end;
    end;
    assert echoes(s, m.epoch, m.peer_epoch) "flit of another epoch while up";
    assert m.age = n.peer_age "flit of an old session passed the epoch check";

    -- ack
    freed := (m.ack + 1 + SEQ_N - base_seq(s)) % SEQ_N;
    assert freed <= n.unacked "ack of a flit never sent";
    for i: 0..REPLAY_FLITS-1 do
      if i < freed then
        undefine n.buf[(n.base_slot + i) % REPLAY_FLITS];
      end;
    end;
    if freed > 0 then
      n.base_slot := (n.base_slot + freed) % REPLAY_FLITS;
      n.unacked := n.unacked - freed;
      n.replays := 0;
      if n.replaying then
        if n.replay_ofs > freed then
          n.replay_ofs := n.replay_ofs - freed;
        else
          n.replay_ofs := 0;
        end;
        if n.replay_ofs >= n.unacked then
          n.replaying := false;
          undefine n.replay_ofs;
        end;
      end;
    end;

    -- nak
    if m.nak != n.nak_seen then
      n.nak_seen := m.nak;
      if n.unacked > 0 then
        start_replay(s);
        if n.state != LINK_UP then
          return;
        end;
      end;
    end;

    -- credit
    n.credit := n.credit + (m.cum + CUM_N - n.last_cum) % CUM_N;
    n.last_cum := m.cum;

    -- power fields
    n.peer_target := m.target;

    -- payload
    if m.kind = PAYLOAD then
      dist := (m.seq + SEQ_N - n.expected) % SEQ_N;
      if dist = 0 then
        assert m.data = n.expect_data "committed data differs from the data sent";
        n.expected := (n.expected + 1) % SEQ_N;
        n.expect_data := (n.expect_data + 1) % DATA_N;
        n.ack_owed := true;
        n.nak_out := false;
        if m.uses_credit then
          n.held := n.held + 1;
        end;
      elsif dist >= SEQ_N - REPLAY_FLITS then
        n.ack_owed := true;
      else
        assert dist < REPLAY_FLITS "flit beyond the replay window";
        if !n.nak_out then
          n.nak := (n.nak + 1) % NAK_N;
          n.nak_out := true;
        end;
      end;
    end;
  end;
end;

procedure take_lanes(s: side_t);
begin
  alias n: node[s] do
    if n.req_mask = 0 then
      n.idle := true;
    else
      n.idle := false;
      n.cur := n.req_mask;
      n.target := n.cur;
    end;
    n.req := false;
    undefine n.req_mask;
    n.pcs_ack := false;
  end;
end;

function quiet_link(): boolean;
begin
  for s: side_t do
    if node[s].state != LINK_UP | node[s].peer_age != 0 | node[s].unacked != 0 |
       chan[s].count != 0 | node[s].req | node[s].pcs_ack | node[s].cur = 0 |
       node[s].target != node[s].cur then
      return false;
    end;
  end;
  return true;
end;

-- uncommitted credit-carrying flits of s at peer p
function credit_in_flight(s: side_t; p: side_t): 0..REPLAY_FLITS;
var done: seq_t;
var total: 0..REPLAY_FLITS;
begin
  done := (node[p].expected + SEQ_N - base_seq(s)) % SEQ_N;
  total := 0;
  for i: 0..REPLAY_FLITS-1 do
    if i >= done & i < node[s].unacked then
      if node[s].buf[(node[s].base_slot + i) % REPLAY_FLITS].uses_credit then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

-- start with the link up at x4, epoch 1 on both sides
startstate
  for s: side_t do
    chan[s].count := 0;
    undefine chan[s].msg;
    node[s].quiet := false;
    node[s].epoch := 1;
    node[s].rec_epoch := 1;
    node[s].state := LINK_INIT;
    clear_link(s);
    node[s].held := 0;
    go_up(s, 0);
    node[s].cur := X4;
    node[s].target := X4;
    node[s].req := false;
    undefine node[s].req_mask;
    node[s].pcs_ack := false;
    node[s].idle := false;
  end;
  lanes := X4;
  resets_left := RESETS;
end;

ruleset s: side_t do

  -- faults
  rule "reset"
    resets_left > 0
  ==>
    resets_left := resets_left - 1;
    reset(s);
  end;

  rule "lose flit"
    chan[s].count > 0
  ==>
    remove(s, 0);
  end;

  rule "quiet time ends"
    node[s].quiet & !any_old(s) & !any_old(other(s))
  ==>
    node[s].quiet := false;
  end;

  -- transmit
  rule "send init"
    node[s].state = LINK_INIT & !node[s].idle & node[s].held = 0 & chan[s].count < CHAN_CAP
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.kind := INIT;
    stamp(s, m);
    push(s, m);
  end;

  -- a flit that starts a transaction takes one credit, others (data, empty) take none
  ruleset uses: boolean do
    rule "send fresh payload"
      can_send_payload(s) & !node[s].replaying & node[s].unacked < REPLAY_FLITS &
      (!uses | node[s].credit > 0) & chan[s].count < CHAN_CAP & TRAFFIC = 1
    ==>
    var m: msg_t;
    var slot: slot_t;
    begin
      alias n: node[s] do
        slot := (n.base_slot + n.unacked) % REPLAY_FLITS;
        assert isundefined(n.buf[slot].data) "replay buffer overwrites an unacked flit";
        n.buf[slot].data := n.fresh;
        n.buf[slot].uses_credit := uses;
        undefine m;
        m.kind := PAYLOAD;
        m.seq := n.next;
        m.data := n.fresh;
        m.uses_credit := uses;
        stamp(s, m);
        push(s, m);
        if uses then
          n.credit := n.credit - 1;
        end;
        n.next := (n.next + 1) % SEQ_N;
        n.fresh := (n.fresh + 1) % DATA_N;
        n.unacked := n.unacked + 1;
      end;
    end;
  end;

  rule "send replayed payload"
    can_send_payload(s) & node[s].replaying & chan[s].count < CHAN_CAP
  ==>
  var m: msg_t;
  var slot: slot_t;
  begin
    alias n: node[s] do
      slot := (n.base_slot + n.replay_ofs) % REPLAY_FLITS;
      undefine m;
      m.kind := PAYLOAD;
      m.seq := (base_seq(s) + n.replay_ofs) % SEQ_N;
      m.data := n.buf[slot].data;
      m.uses_credit := n.buf[slot].uses_credit;
      assert m.data % SEQ_N = m.seq "replayed data is not the flit of that sequence number";
      stamp(s, m);
      push(s, m);
      n.replay_ofs := n.replay_ofs + 1;
      if n.replay_ofs = n.unacked then
        n.replaying := false;
        undefine n.replay_ofs;
      end;
    end;
  end;

  rule "send control"
    node[s].state = LINK_UP & !node[s].idle & chan[s].count < CHAN_CAP &
    (node[s].ack_owed | node[s].nak_out | node[s].answer_owed |
     node[s].target != node[s].cur)
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.kind := CONTROL;
    stamp(s, m);
    push(s, m);
  end;

  -- receive
  ruleset dup: boolean do
    rule "receive"
      chan[other(s)].count > 0 & (!dup | chan[other(s)].msg[0].kind = INIT)
    ==>
    var m: msg_t;
    begin
      m := chan[other(s)].msg[0];
      if !dup then
        remove(other(s), 0);
      end;
      receive(s, m);
    end;
  end;

  -- timers
  -- both timers exceed the round trip, so they expire only with nothing in flight
  rule "nak repeat"
    node[s].state = LINK_UP & node[s].nak_out & chan[s].count = 0 & chan[other(s)].count = 0
  ==>
    node[s].nak := (node[s].nak + 1) % NAK_N;
  end;

  rule "replay timeout"
    node[s].state = LINK_UP & node[s].unacked > 0 & !node[s].replaying &
    node[s].cur != 0 & !node[s].req & chan[s].count = 0 & chan[other(s)].count = 0
  ==>
    start_replay(s);
  end;

  -- receive buffers
  rule "release granule"
    node[s].held > 0
  ==>
    node[s].held := node[s].held - 1;
    if node[s].state = LINK_UP then
      node[s].cum := (node[s].cum + 1) % CUM_N;
      node[s].credit_owed := true;
    end;
  end;

  -- width handshake
  ruleset width: X1..X4 do
    rule "start width change"
      WIDTH_CHANGES = 1 & node[s].state = LINK_UP & node[s].cur != 0 & node[s].target = node[s].cur &
      !node[s].req & !node[s].idle & width != node[s].cur
    ==>
      node[s].target := width;
    end;
  end;

  rule "adopt peer target"
    node[s].state = LINK_UP & node[s].cur != 0 & !node[s].req & !node[s].idle &
    node[s].peer_target != 0 & node[s].peer_target != node[s].cur &
    node[s].peer_target != node[s].target &
    (node[s].target = node[s].cur | node[s].peer_target > node[s].target)
  ==>
    node[s].target := node[s].peer_target;
  end;

  rule "agree and quiesce"
    node[s].state = LINK_UP & node[s].cur != 0 & !node[s].req & !node[s].idle &
    node[s].target != node[s].cur & node[s].peer_target = node[s].target
  ==>
    node[s].req := true;
    node[s].req_mask := node[s].target;
  end;

  rule "enter idle"
    WIDTH_CHANGES = 1 & node[s].state = LINK_UP & node[s].cur = X1 & node[s].target = X1 & !node[s].req &
    !node[s].idle & node[s].unacked = 0 & !node[s].replaying & !node[s].ack_owed &
    !node[s].credit_owed & !node[s].nak_out & !node[s].answer_owed &
    (node[s].peer_target = 0 | node[s].peer_target = X1)
  ==>
    node[s].req := true;
    node[s].req_mask := 0;
  end;

  rule "leave idle"
    node[s].idle & !node[s].req
  ==>
    node[s].req := true;
    node[s].req_mask := X1;
  end;

  -- pcs
  -- an acknowledge the pcs gives one side alone is taken at once
  rule "pcs acknowledges one side"
    node[s].req & !node[s].pcs_ack & (node[s].req_mask = 0 | node[s].req_mask = lanes)
  ==>
    assert node[s].req_mask != 0 | lanes = X1 "idle requested above x1";
    node[s].pcs_ack := true;
    take_lanes(s);
  end;

  rule "pcs acknowledges both sides"
    node[s].req & !node[s].pcs_ack & node[s].req_mask != 0 & node[s].req_mask != lanes &
    node[other(s)].req & !node[other(s)].pcs_ack & node[other(s)].req_mask = node[s].req_mask
  ==>
    lanes := node[s].req_mask;
    node[s].pcs_ack := true;
    node[other(s)].pcs_ack := true;
  end;

  rule "lane acknowledge"
    node[s].pcs_ack
  ==>
    take_lanes(s);
  end;

end;

-- liveness is judged once no further reset can come
rule "no further resets"
  resets_left > 0
==>
  resets_left := 0;
end;

-- properties
invariant "lanes agree with a side at rest"
  forall s: side_t do
    (node[s].cur != 0 & !node[s].pcs_ack) -> node[s].cur = lanes
  end;

invariant "idle only at x1"
  forall s: side_t do
    node[s].idle -> lanes = X1
  end;

invariant "credits balance within a session"
  forall s: side_t do
    (node[s].state = LINK_UP & node[other(s)].state = LINK_UP &
     node[s].peer_age = 0 & node[other(s)].peer_age = 0) ->
    node[s].credit + credit_in_flight(s, other(s)) + node[other(s)].held +
      (node[other(s)].cum + CUM_N - node[s].last_cum) % CUM_N = GRANT
  end;

liveness "link can always return to quiet"
  resets_left != 0 | quiet_link();
