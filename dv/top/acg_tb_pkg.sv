package acg_tb_pkg;

  import acg_pkg::*;

  localparam int unsigned NODES = 2;
  localparam int unsigned LANE_BYTES = AXI_DATA_W / 8;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned ERROR_LIMIT = 20;

  typedef enum int {
    TXN_READ,
    TXN_WRITE,
    TXN_ATOMIC
  } txn_kind_e;

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef byte unsigned byte_q_t[$];

  // simulation state shared by every component
  longint unsigned cycle;
  int unsigned error_count;
  int unsigned check_count;

  // cover points, printed at the end of every test
  int unsigned cover_hits[string];

  function automatic void cover_define(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
  endfunction

  function automatic void cover_hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  function automatic void tb_error(string msg);
    error_count++;
    $display("%%Error-TB [%0d] %s", cycle, msg);
    if (error_count >= ERROR_LIMIT) $fatal(1, "too many errors");
  endfunction

  // reports a repeating protocol fault once and counts the rest
  int unsigned fault_counts[string];

  function automatic void tb_fault(string name, string msg);
    if (!fault_counts.exists(name)) begin
      fault_counts[name] = 0;
      tb_error(msg);
    end
    fault_counts[name]++;
  endfunction

  function automatic void tb_check(bit condition, string msg);
    check_count++;
    if (!condition) tb_error(msg);
  endfunction

  // knobs given on the command line are checked against the ones a test uses
  import "DPI-C" function int acg_tb_arg_count();
  import "DPI-C" function string acg_tb_arg(input int index);

  // set by the manager models only when they draw random requests
  localparam string RANDOM_TRAFFIC_KNOBS =
      "span ids mix_read mix_write mix_atomic mix_miss max_len short";

  bit knob_used[string];

  function automatic int unsigned knob_value(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic int unsigned plusarg_int(string name, int unsigned default_value);
    knob_used[name] = 1;
    return knob_value(name, default_value);
  endfunction

  function automatic void split_words(string text, ref string words[$]);
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (i > start) words.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function automatic void knobs_use(string names);
    string words[$];
    split_words(names, words);
    foreach (words[i]) knob_used[words[i]] = 1;
  endfunction

  // names of the plusargs given, except simulator, test selection and trace options
  function automatic void knobs_given(ref string names[$]);
    int count;
    count = acg_tb_arg_count();
    if (count < 0) $fatal(1, "the command line could not be read to check the test's knobs");
    for (int i = 1; i < count; i++) begin
      string word;
      string name;
      word = acg_tb_arg(i);
      if (word.len() < 2 || word[0] != "+") continue;
      name = word.substr(1, word.len() - 1);
      for (int k = 0; k < name.len(); k++) begin
        if (name[k] == "=") begin
          name = name.substr(0, k - 1);
          break;
        end
      end
      if (name.len() >= 10 && name.substr(0, 9) == "verilator+") continue;
      if (name.len() >= 6 && name.substr(0, 5) == "trace_") continue;
      if (name == "test" || name == "base" || name == "watch" || name == "activity_file") continue;
      names.push_back(name);
    end
  endfunction

  // every knob given is read by the common setup or is one the test names as its own
  function automatic void knobs_check_start(string test, string own);
    string words[$];
    string given[$];
    bit allowed[string];
    split_words(own, words);
    foreach (words[i]) allowed[words[i]] = 1;
    knobs_given(given);
    foreach (given[i])
      if (!knob_used.exists(given[i]) && !allowed.exists(given[i]))
        $fatal(1, "test %s has no use for +%s", test, given[i]);
  endfunction

  // a test that sets a model itself refuses the knob that would otherwise set it
  function automatic void knobs_set_by_test(string test, string names);
    string words[$];
    split_words(names, words);
    foreach (words[i])
      if ($test$plusargs({words[i], "="}))
        $fatal(1, "test %s sets %s itself and cannot take +%s", test, words[i], words[i]);
  endfunction

  function automatic void knobs_check_end(string test);
    string given[$];
    knobs_given(given);
    foreach (given[i])
      if (!knob_used.exists(given[i]))
        tb_error($sformatf("+%s was given, but test %s never used it", given[i], test));
  endfunction

  // initial memory content
  function automatic byte unsigned init_byte(longint unsigned addr);
    longint unsigned mix;
    mix = (addr ^ (addr >> 17)) * 64'h9E37_79B9_7F4A_7C15;
    return byte'(mix >> 29);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // axi burst geometry
  function automatic longint unsigned beat_addr(longint unsigned addr, int unsigned size,
                                                int unsigned len, int unsigned burst,
                                                int unsigned beat);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned boundary;
    bytes   = 64'd1 << size;
    aligned = addr & ~(bytes - 1);
    if (burst == BURST_FIXED) return addr;
    if (beat == 0) return addr;
    if (burst == BURST_WRAP) begin
      total    = bytes * (len + 1);
      boundary = (addr / total) * total;
      return boundary + ((addr - boundary + beat * bytes) % total);
    end
    return aligned + beat * bytes;
  endfunction

  // byte lanes [low, high] of one beat
  function automatic void beat_lanes(longint unsigned addr, int unsigned size, int unsigned len,
                                     int unsigned burst, int unsigned beat, output int unsigned low,
                                     output int unsigned high, output longint unsigned line);
    longint unsigned at;
    longint unsigned bytes;
    bytes = 64'd1 << size;
    at    = beat_addr(addr, size, len, burst, beat);
    low   = int'(at % LANE_BYTES);
    high  = int'((at & ~(bytes - 1)) % LANE_BYTES + bytes - 1);
    line  = at - (at % LANE_BYTES);
  endfunction

  // atomic arithmetic on little-endian operands of up to 16 bytes
  function automatic logic [127:0] atomic_alu(logic [AXI_ATOP_W-1:0] atop, int unsigned bytes,
                                              logic [127:0] old, logic [127:0] operand,
                                              logic [127:0] swap);
    logic [127:0] mask;
    logic [127:0] sign;
    logic [127:0] result;
    logic signed_less;
    mask = (bytes >= 16) ? '1 : ((128'd1 << (bytes * 8)) - 1);
    sign = 128'd1 << (bytes * 8 - 1);
    old = old & mask;
    operand = operand & mask;
    signed_less = ((old ^ sign) < (operand ^ sign));
    if (atop == ATOP_SWAP) return operand;
    if (atop == ATOP_COMPARE) return (old == operand) ? (swap & mask) : old;
    case (atomic_op_e'(atop[2:0]))
      AOP_ADD: result = old + operand;
      AOP_CLR: result = old & ~operand;
      AOP_EOR: result = old ^ operand;
      AOP_SET: result = old | operand;
      AOP_SMAX: result = signed_less ? operand : old;
      AOP_SMIN: result = signed_less ? old : operand;
      AOP_UMAX: result = (old < operand) ? operand : old;
      default: result = (old < operand) ? old : operand;
    endcase
    return result & mask;
  endfunction

  function automatic logic [127:0] reverse_bytes(logic [127:0] value, int unsigned bytes);
    logic [127:0] result;
    result = '0;
    for (int unsigned i = 0; i < bytes; i++) result[i*8+:8] = value[(bytes-1-i)*8+:8];
    return result;
  endfunction

  // big-endian store and load arithmetic works on byte-reversed operands
  function automatic logic [127:0] atomic_result(logic [AXI_ATOP_W-1:0] atop, int unsigned bytes,
                                                 logic [127:0] old, logic [127:0] operand,
                                                 logic [127:0] swap);
    if (atop[5:4] != ATOP_OTHER && atop[3])
      return reverse_bytes(atomic_alu(atop, bytes, reverse_bytes(old, bytes),
                                      reverse_bytes(operand, bytes), swap), bytes);
    return atomic_alu(atop, bytes, old, operand, swap);
  endfunction

  function automatic bit atop_returns_data(logic [AXI_ATOP_W-1:0] atop);
    return atop[5:4] == ATOP_LOAD || atop[5:4] == ATOP_OTHER;
  endfunction

  // one AXI request as issued by a manager BFM
  class acg_tb_txn;
    int unsigned uid;
    int node;
    int dst;
    txn_kind_e kind;
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    logic [AXI_ATOP_W-1:0] atop;
    beat_t wdata[$];
    strb_t wstrb[$];
    beat_t rdata[$];
    logic [AXI_RESP_W-1:0] rresp[$];
    longint unsigned rtime[$];
    logic [AXI_RESP_W-1:0] bresp;
    bit got_b;
    bit abandoned;
    bit may_fail;
    bit must_fail;
    bit axi_violation;
    int wlast_beat;
    longint unsigned t_issue;
    longint unsigned t_accept;
    longint unsigned t_done;
    longint unsigned order;

    function new();
      t_accept = NEVER;
      t_done   = NEVER;
      dst      = -1;
      wlast_beat = -1;
    endfunction

    function bit expects_r();
      return kind == TXN_READ || (kind == TXN_ATOMIC && atop_returns_data(atop));
    endfunction

    function bit expects_b();
      return kind != TXN_READ;
    endfunction

    function int unsigned r_beats();
      return (kind == TXN_READ) ? len + 1 : 1;
    endfunction

    function string describe();
      string kind_name;
      kind_name = (kind == TXN_READ) ? "read" : (kind == TXN_WRITE) ? "write" : "atomic";
      return $sformatf("node %0d %s uid %0d id %0d addr %h len %0d size %0d burst %0d atop %h",
                       node, kind_name, uid, id, addr, len, size, burst, atop);
    endfunction
  endclass

  // one write or atomic seen by the reference memory
  class acg_tb_wrec;
    acg_tb_txn txn;
    int src;
    longint unsigned order;
    longint unsigned t_accept;
    longint unsigned t_done;
    bit resolved;
    bit no_effect;
    byte_q_t vals[longint unsigned];
    byte unsigned last_vals[longint unsigned];
  endclass

  // local memory behind one node's manager port
  class acg_tb_memory;
    byte unsigned data[longint unsigned];

    function byte unsigned peek(longint unsigned addr);
      if (data.exists(addr)) return data[addr];
      return init_byte(addr);
    endfunction

    function void poke(longint unsigned addr, byte unsigned value);
      data[addr] = value;
    endfunction
  endclass

  // a range of local memory that answers every access with an error status
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [AXI_RESP_W-1:0] resp;
  } memory_error_t;

  class acg_tb_window;
    bit enable;
    longint unsigned base;
    longint unsigned mask;
    int dst;
  endclass

  // transaction-level reference model
  class acg_tb_model;
    acg_tb_wrec history[longint unsigned][$];
    acg_tb_window windows[NODES][NUM_WINDOWS];
    int node_of_id[int];
    int node_id[NODES];
    longint unsigned next_order;
    int unsigned reads_checked;
    int unsigned writes_checked;
    int unsigned atomics_checked;
    int unsigned decerr_checked;
    int unsigned ambiguous_bytes;

    memory_error_t memory_errors[NODES][$];

    function new();
      foreach (windows[node, index]) windows[node][index] = new();
    endfunction

    // status that a node's local memory gives an access at addr
    function logic [AXI_RESP_W-1:0] memory_resp(int node, longint unsigned addr);
      if (node < 0) return RESP_OKAY;
      foreach (memory_errors[node][i])
        if (memory_errors[node][i].low <= addr && addr <= memory_errors[node][i].high)
          return memory_errors[node][i].resp;
      return RESP_OKAY;
    endfunction

    // a response carries the worst status of its pieces
    function logic [AXI_RESP_W-1:0] worse(logic [AXI_RESP_W-1:0] first,
                                          logic [AXI_RESP_W-1:0] second);
      if (first == RESP_DECERR || second == RESP_DECERR) return RESP_DECERR;
      if (first == RESP_SLVERR || second == RESP_SLVERR) return RESP_SLVERR;
      return RESP_OKAY;
    endfunction

    // status of one beat of a request that reaches the peer
    function logic [AXI_RESP_W-1:0] beat_resp(acg_tb_txn txn, int unsigned beat);
      logic [AXI_RESP_W-1:0] want;
      want = expected_resp(txn);
      if (want != RESP_OKAY) return want;
      return memory_resp(txn.dst, beat_addr(txn.addr, txn.size, txn.len, txn.burst, beat));
    endfunction

    function logic [AXI_RESP_W-1:0] burst_resp(acg_tb_txn txn);
      logic [AXI_RESP_W-1:0] want;
      want = expected_resp(txn);
      for (int beat = 0; beat <= int'(txn.len); beat++) want = worse(want, beat_resp(txn, beat));
      return want;
    endfunction

    function void set_node_id(int node, int id);
      node_id[node] = id;
      node_of_id[id] = node;
    endfunction

    function void set_window(int node, int index, bit enable, longint unsigned base,
                             longint unsigned mask, int dst_id);
      windows[node][index].enable = enable;
      windows[node][index].base = base;
      windows[node][index].mask = mask;
      windows[node][index].dst = dst_id;
    endfunction

    function void clear_windows(int node);
      foreach (windows[node][index]) windows[node][index].enable = 0;
    endfunction

    // destination node index, or -1 on a window miss
    function int lookup(int node, longint unsigned addr);
      longint unsigned page;
      page = (addr >> WINDOW_LSB) & ((64'd1 << (ADDR_W - WINDOW_LSB)) - 1);
      for (int index = 0; index < NUM_WINDOWS; index++) begin
        acg_tb_window window;
        window = windows[node][index];
        if (window.enable && ((page & window.mask) == (window.base & window.mask))) begin
          if (node_of_id.exists(window.dst)) return node_of_id[window.dst];
          return -2;
        end
      end
      return -1;
    endfunction

    // values a reader may see at addr when it was accepted at t_start and answered at t_end
    function byte_q_t candidates(longint unsigned addr, longint unsigned t_start,
                                 longint unsigned t_end, acg_tb_wrec self);
      byte_q_t result;
      acg_tb_wrec records[$];
      bit init_ok;
      bit any_finished;
      longint unsigned latest_accept;
      bit source_finished[3*NODES];
      longint unsigned latest_order[3*NODES];
      init_ok = 1;
      if (history.exists(addr)) begin
        records = history[addr];

        // a record that finished before the reader started hides an earlier record of its
        // source and any record done before it was accepted, so two summaries of the finished
        // records replace a search of the whole history for every record
        any_finished = 0;
        latest_accept = 0;
        foreach (source_finished[src]) begin
          source_finished[src] = 0;
          latest_order[src] = 0;
        end
        foreach (records[i]) begin
          acg_tb_wrec record;
          record = records[i];
          if (record == self || record.no_effect || !record.resolved) continue;
          if (record.t_done == NEVER || record.t_done >= t_start) continue;
          init_ok = 0;
          if (!any_finished || record.t_accept > latest_accept) latest_accept = record.t_accept;
          any_finished = 1;
          if (!source_finished[record.src] || record.order > latest_order[record.src])
            latest_order[record.src] = record.order;
          source_finished[record.src] = 1;
        end

        foreach (records[i]) begin
          acg_tb_wrec record;
          record = records[i];
          if (record == self || record.no_effect) continue;
          if (record.t_accept >= t_end) continue;
          if (any_finished && record.t_done != NEVER && record.t_done < latest_accept) continue;
          if (source_finished[record.src] && latest_order[record.src] > record.order) continue;
          if (!record.resolved || record.vals[addr].size() == 0) begin
            // an unresolved atomic could hold anything
            result = {};
            ambiguous_bytes++;
            return result;
          end
          // every beat of a FIXED burst is a candidate until its B, and the last one after it
          if (record.last_vals.exists(addr) && record.t_done != NEVER && record.t_done < t_start)
            result.push_back(record.last_vals[addr]);
          else foreach (record.vals[addr][k]) result.push_back(record.vals[addr][k]);
        end
      end
      if (init_ok) result.push_back(init_byte(addr));
      return result;
    endfunction

    function bit byte_ok(byte_q_t allowed, byte unsigned value);
      if (allowed.size() == 0) return 1;
      foreach (allowed[i]) if (allowed[i] == value) return 1;
      return 0;
    endfunction

    function void cover_request(acg_tb_txn txn);
      string kind_name;
      string burst_name;
      if (txn.kind == TXN_ATOMIC) begin
        string op_name;
        case (txn.atop[5:4])
          ATOP_STORE: op_name = "store";
          ATOP_LOAD: op_name = "load";
          default: op_name = (txn.atop == ATOP_SWAP) ? "swap" : "compare";
        endcase
        cover_hit($sformatf("atomic_%s_size%0d", op_name, txn.size));
        if (txn.atop[5:4] != ATOP_OTHER)
          cover_hit($sformatf("atomic_%s_op%0d", op_name, txn.atop[2:0]));
        if (txn.atop[5:4] != ATOP_OTHER && txn.atop[3]) cover_hit("atomic_big_endian");
        if (!atomic_legal(txn)) cover_hit("atomic_illegal");
        return;
      end
      kind_name = (txn.kind == TXN_READ) ? "read" : "write";
      burst_name = (txn.burst == BURST_INCR) ? "incr" :
          (txn.burst == BURST_WRAP) ? "wrap" : "fixed";
      cover_hit({kind_name, "_", burst_name});
      if (txn.size < 7) cover_hit({kind_name, "_narrow"});
      if (txn.burst == BURST_INCR && txn.addr % (1 << txn.size) != 0)
        cover_hit({kind_name, "_unaligned_incr"});
      if (txn.len >= 8) cover_hit({kind_name, "_long_burst"});
      if (txn.kind == TXN_WRITE) begin
        bit partial;
        bit outside;
        partial = 0;
        outside = 0;
        for (int beat = 0; beat <= txn.len; beat++) begin
          int unsigned low;
          int unsigned high;
          longint unsigned line;
          beat_lanes(txn.addr, txn.size, txn.len, txn.burst, beat, low, high, line);
          for (int lane = 0; lane < int'(LANE_BYTES); lane++) begin
            if (lane >= int'(low) && lane <= int'(high) && !txn.wstrb[beat][lane]) partial = 1;
            if ((lane < int'(low) || lane > int'(high)) && txn.wstrb[beat][lane]) outside = 1;
          end
        end
        if (partial) cover_hit("write_partial_strobe");
        if (outside) cover_hit("write_strobe_outside_lanes");
      end
    endfunction

    // request accepted on AR or AW
    function void accepted(acg_tb_txn txn);
      txn.order = next_order++;
      if (fault_window[txn.node]) txn.may_fail = 1;
      cover_request(txn);
      txn.dst = lookup(txn.node, txn.addr);
      if (txn.dst < 0) cover_hit("window_miss");
      if (txn.dst < 0) return;
      // a burst that breaks the AXI rules is answered at the subordinate and never executed
      if (txn.axi_violation) return;
      if (txn.kind == TXN_ATOMIC && !atomic_legal(txn)) return;
      if (txn.kind == TXN_WRITE) add_write(txn);
      if (txn.kind == TXN_ATOMIC) add_atomic(txn);
    endfunction

    function acg_tb_wrec new_record(acg_tb_txn txn);
      acg_tb_wrec record;
      record = new();
      record.txn = txn;
      record.src = txn.node;
      record.order = txn.order;
      record.t_accept = txn.t_accept;
      record.t_done = NEVER;
      return record;
    endfunction

    function void add_write(acg_tb_txn txn);
      acg_tb_wrec record;
      record = new_record(txn);
      record.resolved = 1;
      for (int beat = 0; beat <= txn.len; beat++) begin
        int unsigned low;
        int unsigned high;
        longint unsigned line;
        beat_lanes(txn.addr, txn.size, txn.len, txn.burst, beat, low, high, line);
        for (int lane = low; lane <= high; lane++) begin
          longint unsigned at;
          if (!txn.wstrb[beat][lane]) continue;
          at = line + lane;
          if (memory_resp(txn.dst, at) != RESP_OKAY) continue;
          if (!record.vals.exists(at)) begin
            history[at].push_back(record);
            record.vals[at] = '{txn.wdata[beat][lane*8+:8]};
          end else begin
            // beats of a FIXED burst land one after another, so each is visible for a while
            byte_q_t values;
            values = record.vals[at];
            values.push_back(txn.wdata[beat][lane*8+:8]);
            record.vals[at] = values;
            record.last_vals[at] = txn.wdata[beat][lane*8+:8];
          end
        end
      end
      txn_records[txn.uid] = record;
    endfunction

    acg_tb_wrec txn_records[int unsigned];

    // operand geometry of an atomic
    function void atomic_geometry(acg_tb_txn txn, output int unsigned bytes,
                                  output int unsigned operand_lane, output int unsigned swap_lane);
      int unsigned total;
      total = 1 << txn.size;
      operand_lane = int'(txn.addr % LANE_BYTES);
      if (txn.atop == ATOP_COMPARE) begin
        bytes = total / 2;
        swap_lane = (txn.addr % total == 0) ? operand_lane + bytes : operand_lane - bytes;
      end else begin
        bytes = total;
        swap_lane = operand_lane;
      end
    endfunction

    function void add_atomic(acg_tb_txn txn);
      acg_tb_wrec record;
      int unsigned bytes;
      int unsigned operand_lane;
      int unsigned swap_lane;
      record = new_record(txn);
      record.resolved = 0;
      atomic_geometry(txn, bytes, operand_lane, swap_lane);
      for (int unsigned i = 0; i < bytes; i++) begin
        longint unsigned at;
        at = txn.addr + i;
        history[at].push_back(record);
        record.vals[at] = {};
      end
      txn_records[txn.uid] = record;
    endfunction

    // single INCR beat, AXI5 size, aligned to the operand; AXI5 gives an AtomicCompare that
    // addresses the upper half of its window the WRAP type
    function bit atomic_legal(acg_tb_txn txn);
      int unsigned operand;
      if (txn.len != 0) return 0;
      if (txn.atop == ATOP_COMPARE) begin
        if (txn.size < 1 || txn.size > 5) return 0;
        operand = (1 << txn.size) / 2;
        if (txn.burst == BURST_WRAP) return txn.addr % (1 << txn.size) == operand;
      end else begin
        if (txn.size > 3) return 0;
        operand = 1 << txn.size;
      end
      if (txn.burst != BURST_INCR) return 0;
      return txn.addr % operand == 0;
    endfunction

    function logic [AXI_RESP_W-1:0] expected_resp(acg_tb_txn txn);
      if (txn.dst == -1 || txn.dst == -2) return RESP_DECERR;
      if (txn.axi_violation) return axi_violation_resp;
      if (txn.kind == TXN_ATOMIC && !atomic_legal(txn)) return RESP_SLVERR;
      if (txn.must_fail) return RESP_SLVERR;
      return RESP_OKAY;
    endfunction

    int unsigned fault_responses;

    // response of a burst that breaks the AXI rules, from the interface specification
    logic [AXI_RESP_W-1:0] axi_violation_resp = RESP_SLVERR;

    // a request cut off by a link fault or a timeout may answer SLVERR in place of OKAY
    function bit resp_ok(acg_tb_txn txn, logic [AXI_RESP_W-1:0] want,
                         logic [AXI_RESP_W-1:0] got);
      if (got == want) return 1;
      return txn.may_fail && want == RESP_OKAY && got == RESP_SLVERR;
    endfunction

    // a remote request answered SLVERR after a fault may still have executed at the peer
    function bit fault_outcome(acg_tb_txn txn, logic [AXI_RESP_W-1:0] got);
      return got == RESP_SLVERR && expected_resp(txn) != RESP_DECERR &&
          (txn.must_fail || txn.may_fail) && (txn.kind != TXN_ATOMIC || atomic_legal(txn));
    endfunction

    // read or data-returning atomic finished
    function void read_done(acg_tb_txn txn);
      logic [AXI_RESP_W-1:0] want;
      want = expected_resp(txn);
      if (txn.kind == TXN_ATOMIC) begin
        atomic_done(txn);
        return;
      end
      reads_checked++;
      if (want == RESP_DECERR) decerr_checked++;
      for (int beat = 0; beat <= txn.len; beat++) begin
        int unsigned low;
        int unsigned high;
        longint unsigned line;
        want = beat_resp(txn, beat);
        tb_check(resp_ok(txn, want, txn.rresp[beat]),
                 $sformatf("%s beat %0d: RRESP %0d, expected %0d", txn.describe(), beat,
                           txn.rresp[beat], want));
        if (fault_outcome(txn, txn.rresp[beat])) begin
          fault_responses++;
          tb_check(txn.rdata[beat] == '0, $sformatf("%s beat %0d: error beat with data",
                                                    txn.describe(), beat));
          continue;
        end
        if (want != RESP_OKAY) begin
          tb_check(txn.rdata[beat] == '0, $sformatf("%s beat %0d: error beat with data",
                                                    txn.describe(), beat));
          continue;
        end
        beat_lanes(txn.addr, txn.size, txn.len, txn.burst, beat, low, high, line);
        for (int lane = low; lane <= high; lane++) begin
          byte_q_t allowed;
          byte unsigned got;
          got = txn.rdata[beat][lane*8+:8];
          allowed = candidates(line + lane, txn.t_accept, txn.rtime[beat], null);
          if (!byte_ok(allowed, got)) begin
            tb_error($sformatf("%s beat %0d byte %h: read %h, allowed %p", txn.describe(), beat,
                               line + lane, got, allowed));
            return;
          end
        end
      end
    endfunction

    function void write_done(acg_tb_txn txn);
      logic [AXI_RESP_W-1:0] want;
      if (txn.kind == TXN_ATOMIC) begin
        atomic_done(txn);
        return;
      end
      writes_checked++;
      want = burst_resp(txn);
      if (want == RESP_DECERR) decerr_checked++;
      tb_check(resp_ok(txn, want, txn.bresp),
               $sformatf("%s: BRESP %0d, expected %0d", txn.describe(), txn.bresp, want));
      if (txn_records.exists(txn.uid)) begin
        acg_tb_wrec record;
        record = txn_records[txn.uid];
        // a write that failed after a fault stays open, as if it could still land
        if (fault_outcome(txn, txn.bresp)) begin
          fault_responses++;
          return;
        end
        record.t_done = txn.t_done;
        if (txn.bresp != RESP_OKAY && expected_resp(txn) != RESP_OKAY) record.no_effect = 1;
      end
    endfunction

    // set when local memory fails exclusive writes at random, so the retry limit can run out
    bit retry_can_fail;

    // an atomic completes when both its R (if any) and B have arrived
    function void atomic_done(acg_tb_txn txn);
      acg_tb_wrec record;
      int unsigned bytes;
      int unsigned operand_lane;
      int unsigned swap_lane;
      logic [127:0] operand;
      logic [127:0] swap;
      logic [127:0] old;
      logic [AXI_RESP_W-1:0] want;
      if (!txn.got_b || (txn.expects_r() && txn.rdata.size() == 0)) return;
      atomics_checked++;
      want = expected_resp(txn);
      if (want == RESP_OKAY) want = memory_resp(txn.dst, txn.addr);
      if (fault_outcome(txn, txn.bresp)) begin
        fault_responses++;
        if (txn.expects_r()) begin
          tb_check(txn.rresp[0] == RESP_SLVERR,
                   $sformatf("%s: RRESP %0d, BRESP SLVERR", txn.describe(), txn.rresp[0]));
          tb_check(txn.rdata[0] == '0, $sformatf("%s: error beat with data", txn.describe()));
        end
        // it may have run at the peer with any old value, so its bytes are left open
        if (txn_records.exists(txn.uid)) begin
          record = txn_records[txn.uid];
          foreach (record.vals[at]) record.vals[at] = {};
          record.resolved = 1;
          ambiguous_bytes++;
        end
        return;
      end
      if (retry_can_fail && want == RESP_OKAY && txn.bresp == RESP_SLVERR) begin
        cover_hit("atomic_retries_exhausted");
        want = RESP_SLVERR;
      end
      if (want == RESP_DECERR) decerr_checked++;
      tb_check(txn.bresp == want,
               $sformatf("%s: BRESP %0d, expected %0d", txn.describe(), txn.bresp, want));
      if (txn.expects_r()) begin
        tb_check(txn.rresp[0] == want,
                 $sformatf("%s: RRESP %0d, expected %0d", txn.describe(), txn.rresp[0], want));
        if (want != RESP_OKAY)
          tb_check(txn.rdata[0] == '0, $sformatf("%s: error beat with data", txn.describe()));
      end
      if (!txn_records.exists(txn.uid)) return;
      record = txn_records[txn.uid];
      record.t_done = txn.t_done;
      if (txn.bresp != RESP_OKAY) begin
        record.no_effect = 1;
        record.resolved = 1;
        return;
      end
      atomic_geometry(txn, bytes, operand_lane, swap_lane);
      operand = '0;
      swap = '0;
      for (int unsigned i = 0; i < bytes; i++) begin
        operand[i*8+:8] = txn.wdata[0][(operand_lane+i)*8+:8];
        swap[i*8+:8] = txn.wdata[0][(swap_lane+i)*8+:8];
      end
      if (txn.expects_r()) begin
        // old value comes back in the response, check it against the history
        old = '0;
        for (int unsigned i = 0; i < bytes; i++) begin
          byte_q_t allowed;
          old[i*8+:8] = txn.rdata[0][(operand_lane+i)*8+:8];
          allowed = candidates(txn.addr + i, txn.t_accept, txn.rtime[0], record);
          if (!byte_ok(allowed, old[i*8+:8])) begin
            tb_error($sformatf("%s byte %0d: old value %h, allowed %p", txn.describe(), i,
                               old[i*8+:8], allowed));
            return;
          end
        end
        if (txn.atop == ATOP_COMPARE)
          cover_hit(old == operand ? "compare_equal" : "compare_differs");
        resolve_atomic(record, txn, bytes, old, operand, swap);
      end else begin
        resolve_store(record, txn, bytes, operand, swap);
      end
    endfunction

    function void resolve_atomic(acg_tb_wrec record, acg_tb_txn txn, int unsigned bytes,
                                 logic [127:0] old, logic [127:0] operand, logic [127:0] swap);
      logic [127:0] result;
      result = atomic_result(txn.atop, bytes, old, operand, swap);
      for (int unsigned i = 0; i < bytes; i++) begin
        record.vals[txn.addr+i] = '{result[i*8+:8]};
      end
      record.resolved = 1;
    endfunction

    // AtomicStore returns no data, so every old value the history allows is tried
    function void resolve_store(acg_tb_wrec record, acg_tb_txn txn, int unsigned bytes,
                                logic [127:0] operand, logic [127:0] swap);
      logic [127:0] olds[$];
      acg_tb_wrec sources[$];
      olds.push_back('0);
      for (int unsigned i = 0; i < bytes; i++) begin
        byte_q_t allowed;
        logic [127:0] grown[$];
        allowed = candidates(txn.addr + i, txn.t_accept, txn.t_done, record);
        if (allowed.size() == 0 || allowed.size() * olds.size() > 64) begin
          ambiguous_bytes++;
          record.resolved = 1;
          for (int unsigned j = 0; j < bytes; j++) record.vals[txn.addr+j] = {};
          return;
        end
        foreach (olds[k]) begin
          foreach (allowed[m]) begin
            logic [127:0] value;
            value = olds[k];
            value[i*8+:8] = allowed[m];
            grown.push_back(value);
          end
        end
        olds = grown;
      end
      for (int unsigned i = 0; i < bytes; i++) record.vals[txn.addr+i] = {};
      foreach (olds[k]) begin
        logic [127:0] result;
        result = atomic_result(txn.atop, bytes, olds[k], operand, swap);
        for (int unsigned i = 0; i < bytes; i++) begin
          byte unsigned value;
          byte_q_t values;
          bit seen;
          value = result[i*8+:8];
          values = record.vals[txn.addr+i];
          seen = 0;
          foreach (values[m]) if (values[m] == value) seen = 1;
          if (!seen) values.push_back(value);
          record.vals[txn.addr+i] = values;
        end
      end
      record.resolved = 1;
    endfunction

    // a write by the local accelerator, straight into one node's memory
    function void local_write(int node, longint unsigned addr, logic [127:0] data,
                              int unsigned bytes);
      acg_tb_wrec record;
      acg_tb_txn txn;
      txn = new();
      txn.kind = TXN_WRITE;
      txn.node = NODES + node;
      txn.dst = node;
      txn.addr = addr;
      txn.size = $clog2(bytes);
      txn.t_accept = cycle;
      txn.t_done = cycle;
      record = new_record(txn);
      record.order = next_order++;
      record.t_done = cycle;
      record.resolved = 1;
      for (int unsigned i = 0; i < bytes; i++) begin
        history[addr+i].push_back(record);
        record.vals[addr+i] = '{data[i*8+:8]};
      end
    endfunction

    // a write of a source that the channel stands in for, put on the link at t_accept and
    // answered at t_done
    function void stand_in_write(int node, longint unsigned addr, byte_q_t values,
                                 longint unsigned t_accept, longint unsigned t_done);
      acg_tb_wrec record;
      acg_tb_txn txn;
      txn = new();
      txn.kind = TXN_WRITE;
      txn.node = 2 * NODES + node;
      txn.dst = node;
      txn.addr = addr;
      txn.len = 0;
      txn.size = 0;
      txn.t_accept = t_accept;
      txn.t_done = t_done;
      record = new_record(txn);
      record.order = next_order++;
      record.t_done = t_done;
      record.resolved = 1;
      foreach (values[i]) begin
        history[addr+i].push_back(record);
        record.vals[addr+i] = '{values[i]};
      end
    endfunction

    // requests lost to a reset of both nodes stay in the history as unfinished writes
    function void abandon(acg_tb_txn txn);
      txn.abandoned = 1;
      if (txn_records.exists(txn.uid) && !txn_records[txn.uid].resolved) begin
        acg_tb_wrec record;
        record = txn_records[txn.uid];
        // an abandoned atomic may or may not have written, so it is left open
        foreach (record.vals[at]) record.vals[at] = {};
        record.resolved = 1;
        ambiguous_bytes++;
      end
    endfunction

    function void show_history(longint unsigned addr);
      if (!history.exists(addr)) return;
      foreach (history[addr][i])
        $display("  history: %s accepted %0d done %0d values %p%s", history[addr][i].txn.describe(),
                 history[addr][i].t_accept, history[addr][i].t_done, history[addr][i].vals[addr],
                 history[addr][i].txn.abandoned ? " abandoned" : "");
    endfunction

    // final memory image of one node
    function int unsigned check_memory(int node, acg_tb_memory memory);
      int unsigned checked;
      checked = 0;
      foreach (memory.data[at]) begin
        byte_q_t allowed;
        allowed = candidates(at, NEVER, NEVER, null);
        checked++;
        if (allowed.size() > 1) cover_hit("final_byte_order_free");
        if (!byte_ok(allowed, memory.data[at])) begin
          tb_error($sformatf("node %0d memory %h holds %h, allowed %p", node, at, memory.data[at],
                             allowed));
          show_history(at);
          break;
        end
      end
      foreach (history[at]) begin
        if (!memory.data.exists(at)) begin
          byte_q_t allowed;
          allowed = candidates(at, NEVER, NEVER, null);
          if (history[at][0].txn.dst != node) continue;
          if (!byte_ok(allowed, init_byte(at))) begin
            tb_error($sformatf("node %0d memory %h never written, allowed %p", node, at, allowed));
            break;
          end
        end
      end
      return checked;
    endfunction
  endclass

  acg_tb_model model;
  acg_tb_memory memories[NODES];

  // atomic blocks in flight, shared by both generators
  bit atomic_busy[longint unsigned];

  // flit monitor events
  typedef struct {
    longint unsigned cycle;
    int monitor;
    logic [OPCODE_W-1:0] opcode;
    logic [TAG_W-1:0] tag;
    logic [ADDR_W-1:0] addr;
    logic [SLOT_W-1:0] header;
  } hdr_event_t;

  hdr_event_t hdr_events[$];
  bit record_headers;

  // registers and interrupt bits that the link tests use
  localparam logic [11:0] REG_GRANT_REQ_HDR = 12'h010;
  localparam logic [11:0] REG_GRANT_REQ_DATA = 12'h014;
  localparam logic [11:0] REG_TAG_TIMEOUT = 12'h020;
  localparam logic [11:0] REG_REPLAY_TIMEOUT = 12'h024;
  localparam logic [11:0] REG_ERR_INFO = 12'h800;
  localparam int unsigned IRQ_CRC_ERROR = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_PEER_RESET = 2;
  localparam int unsigned IRQ_TAG_TIMEOUT = 3;
  localparam int unsigned IRQ_LATE_RESPONSE = 4;
  localparam int unsigned IRQ_MALFORMED = 5;
  localparam int unsigned IRQ_NAK = 7;
  localparam int unsigned IRQ_REPLAY_LIMIT = 8;
  localparam int unsigned IRQ_DECERR = 9;
  localparam int unsigned IRQ_SLVERR = 10;
  localparam int unsigned IRQ_CREDIT_OVERFLOW = 11;
  localparam int unsigned IRQ_AXI_PROTOCOL = 12;
  localparam int unsigned IRQ_RSP_DROPPED = 13;

  // requests accepted while a node's link is being lost may end in SLVERR
  bit fault_window[NODES];

  // error events a test expects in IRQ_STATUS at the end
  bit [31:0] irq_allowed[NODES];

  // flits that the channel broke on purpose, with a good CRC, and their original beats
  typedef struct {
    logic [BEAT_W-1:0] bad0;
    logic [BEAT_W-1:0] bad1;
    logic [BEAT_W-1:0] good0;
    logic [BEAT_W-1:0] good1;
  } malformed_flit_t;

  malformed_flit_t malformed_flits[$];

  // a receive-side monitor checks the slot rules on what the sender meant to send
  function automatic void restore_malformed(inout logic [BEAT_W-1:0] beat0,
                                            inout logic [BEAT_W-1:0] beat1);
    foreach (malformed_flits[i]) begin
      if (malformed_flits[i].bad0 == beat0 && malformed_flits[i].bad1 == beat1) begin
        beat0 = malformed_flits[i].good0;
        beat1 = malformed_flits[i].good1;
        return;
      end
    end
  endfunction

  // requests on the wire whose response has not come back, per requesting node
  bit tag_busy[NODES][NUM_TAGS];
  int unsigned tag_reuse_errors;

  // fresh payload flits by sequence number, and acks on their way back
  typedef struct {
    longint unsigned due;
    logic [SEQ_W-1:0] ack;
  } ack_arrival_t;

  // a transaction that a channel puts into empty slots: its header and data slots
  typedef struct {
    logic [SLOT_W-1:0] header;
    logic [SLOT_W-1:0] data[4];
    int unsigned chunks;
  } injection_t;

  // credits of responses that the channel into a node put into its flits; the channel out of
  // that node takes their returns back out of its link headers, so that the peer's pools stay
  // as the peer itself used them
  int unsigned credit_strip[NODES][NUM_CREDITS];

  // credits of responses that the channel out of a node took out of its peer's flits; the
  // channel into the peer adds their returns to the node's link headers, as the node would
  // have returned them
  int unsigned credit_give[NODES][NUM_CREDITS];

  // credits that each node's own transactions used in this link session, from its fresh flits
  int unsigned credits_sent[NODES][NUM_CREDITS];

  longint unsigned seq_sent_at[NODES][1 << SEQ_W];
  ack_arrival_t ack_arrivals[NODES][$];
  bit [SEQ_W-1:0] ack_at_rx[NODES];
  bit ack_known[NODES];
  int unsigned unacked_max[NODES];
  longint unsigned ack_round_trip_max[NODES];

endpackage
