module acg_tb_axi_mem
  import acg_pkg::*;
  import acg_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_awvalid,
    output logic                   o_awready,
    input  logic [     M_ID_W-1:0] i_awid,
    input  logic [     ADDR_W-1:0] i_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_awsize,
    input  logic [AXI_BURST_W-1:0] i_awburst,
    input  logic                   i_awlock,
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  logic [ AXI_DATA_W-1:0] i_wdata,
    input  logic [ AXI_STRB_W-1:0] i_wstrb,
    input  logic                   i_wlast,
    output logic                   o_bvalid,
    input  logic                   i_bready,
    output logic [     M_ID_W-1:0] o_bid,
    output logic [ AXI_RESP_W-1:0] o_bresp,
    input  logic                   i_arvalid,
    output logic                   o_arready,
    input  logic [     M_ID_W-1:0] i_arid,
    input  logic [     ADDR_W-1:0] i_araddr,
    input  logic [  AXI_LEN_W-1:0] i_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_arsize,
    input  logic [AXI_BURST_W-1:0] i_arburst,
    input  logic                   i_arlock,
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic [     M_ID_W-1:0] o_rid,
    output logic [ AXI_DATA_W-1:0] o_rdata,
    output logic [ AXI_RESP_W-1:0] o_rresp,
    output logic                   o_rlast
);

  localparam int unsigned ID_COUNT = 1 << M_ID_W;
  localparam int unsigned CLASSES = 4;
  localparam int unsigned CLASS_LSB = 8;

  typedef struct {
    longint unsigned ready_at;
    int unsigned beats;
    int unsigned sent;
    logic [AXI_RESP_W-1:0] resp;
    bit in_hold;
    beat_t data[$];
  } read_job_t;

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    bit lock;
    int unsigned beats_in;
    beat_t data[$];
    strb_t strb[$];
  } write_job_t;

  typedef struct {
    bit valid;
    longint unsigned low;
    longint unsigned high;
  } reservation_t;

  // knobs
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned class_step;
  bit stall;
  int unsigned ready_pct;
  int unsigned valid_pct;
  bit exclusive_enable;
  int unsigned exclusive_fail_pct;
  bit interleave;
  int peer_id;
  longint unsigned race_addr;
  logic [127:0] race_data;
  int unsigned race_bytes;
  int unsigned race_delay;
  longint unsigned race_due;
  bit race_armed;
  bit race_done;
  bit hold_wready;
  longint unsigned watch_addr;

  // reads and write responses of one address range wait while hold_range is set
  bit hold_range;
  longint unsigned hold_low;
  longint unsigned hold_high;
  int unsigned held_reads;
  int unsigned held_writes;

  read_job_t read_jobs[ID_COUNT][$];
  longint unsigned b_jobs[ID_COUNT][$];
  logic [AXI_RESP_W-1:0] b_resps[ID_COUNT][$];
  bit b_in_hold[ID_COUNT][$];
  write_job_t write_jobs[$];
  reservation_t reservations[ID_COUNT];
  longint unsigned last_ready[ID_COUNT];
  int unsigned r_current;
  bit r_locked;
  int unsigned r_beat;
  int unsigned reads_seen;
  int unsigned writes_seen;
  int unsigned exclusive_reads;
  int unsigned exclusive_writes;
  int unsigned exclusive_fails;
  int unsigned open_reads;
  int unsigned max_open_reads;
  longint unsigned class_reads[CLASSES];
  longint unsigned class_latency[CLASSES];
  longint unsigned stall_cycles;

  initial begin
    latency_min = 20;
    latency_max = 60;
    class_step = 0;
    stall = 0;
    stall_cycles = 0;
    foreach (class_reads[i]) class_reads[i] = 0;
    foreach (class_latency[i]) class_latency[i] = 0;
    ready_pct = 80;
    valid_pct = 80;
    exclusive_enable = 1;
    exclusive_fail_pct = 0;
    interleave = 1;
    peer_id = -1;
    race_armed = 0;
    race_done = 0;
    race_due = NEVER;
    hold_wready = 0;
    hold_range = 0;
    hold_low = NEVER;
    hold_high = 0;
    held_reads = 0;
    held_writes = 0;
    if (!$value$plusargs("watch=%h", watch_addr)) watch_addr = NEVER;
    r_locked = 0;
    r_beat = 0;
    reads_seen = 0;
    writes_seen = 0;
    exclusive_reads = 0;
    exclusive_writes = 0;
    exclusive_fails = 0;
    open_reads = 0;
    max_open_reads = 0;
    foreach (last_ready[i]) last_ready[i] = 0;
    foreach (reservations[i]) reservations[i].valid = 0;
  end

  // four memory channels interleaved on 256-byte blocks, with latencies spread evenly about the
  // configured range so that the mean over all channels stays the same
  function automatic int unsigned channel_of(longint unsigned addr);
    return int'((addr >> CLASS_LSB) % CLASSES);
  endfunction

  function automatic int unsigned latency_of(longint unsigned addr);
    int latency;
    latency = int'(rand_range(latency_min, latency_max)) + int'(channel_of(addr)) * int'(class_step) -
        (int'(CLASSES - 1) * int'(class_step)) / 2;
    return latency < 1 ? 1 : latency;
  endfunction

  // one id returns in request order, so a fast channel waits behind a slow one of the same id
  function automatic longint unsigned ready_time(int unsigned id, longint unsigned addr);
    longint unsigned at;
    at = cycle + latency_of(addr);
    if (at <= last_ready[id]) at = last_ready[id] + 1;
    last_ready[id] = at;
    return at;
  endfunction

  function automatic void clear_overlapping(int unsigned writer, longint unsigned low,
                                           longint unsigned high);
    for (int id = 0; id < ID_COUNT; id++) begin
      if (id == writer || !reservations[id].valid) continue;
      if (reservations[id].low <= high && low <= reservations[id].high)
        reservations[id].valid = 0;
    end
  endfunction

  function automatic void start_read();
    read_job_t job;
    longint unsigned first;
    longint unsigned last;
    reads_seen++;
    open_reads++;
    if (open_reads > max_open_reads) max_open_reads = open_reads;
    job.beats = i_arlen + 1;
    job.sent = 0;
    job.resp = RESP_OKAY;
    first = NEVER;
    last = 0;
    for (int beat = 0; beat <= i_arlen; beat++) begin
      beat_t data;
      int unsigned low;
      int unsigned high;
      longint unsigned line;
      for (int word = 0; word < AXI_DATA_W / 32; word++) data[word*32+:32] = $urandom;
      beat_lanes(i_araddr, i_arsize, i_arlen, i_arburst, beat, low, high, line);
      for (int lane = low; lane <= high; lane++) begin
        data[lane*8+:8] = memories[NODE].peek(line + lane);
        if (line + lane < first) first = line + lane;
        if (line + lane > last) last = line + lane;
      end
      job.data.push_back(data);
    end
    if (i_arlock) begin
      exclusive_reads++;
      // an armed race lands between this read and the write that follows it
      if (race_armed && first <= race_addr && race_addr <= last) begin
        race_armed = 0;
        race_due = cycle + race_delay;
      end
      if (!exclusive_enable) cover_hit("memory_exclusive_unsupported");
      if (exclusive_enable) begin
        reservations[i_arid].valid = 1;
        reservations[i_arid].low = first;
        reservations[i_arid].high = last;
        job.resp = RESP_EXOKAY;
      end
    end
    // a failing range answers with its status and no reservation
    if (model.memory_resp(NODE, i_araddr) != RESP_OKAY) begin
      job.resp = model.memory_resp(NODE, i_araddr);
      reservations[i_arid].valid = 0;
    end
    job.in_hold = hold_low <= i_araddr && i_araddr <= hold_high;
    if (job.in_hold) held_reads++;
    job.ready_at = ready_time(i_arid, i_araddr);
    class_reads[channel_of(i_araddr)]++;
    class_latency[channel_of(i_araddr)] += job.ready_at - cycle;
    // the completer gives every open read its own id
    tb_check(read_jobs[i_arid].size() == 0,
             $sformatf("node %0d manager ARID %h reused while open", NODE, i_arid));
    read_jobs[i_arid].push_back(job);
  endfunction

  // the local accelerator writes this memory directly, outside the link
  function automatic void local_write();
    for (int unsigned i = 0; i < race_bytes; i++)
      memories[NODE].poke(race_addr + i, race_data[i*8+:8]);
    clear_overlapping(ID_COUNT, race_addr, race_addr + race_bytes - 1);
    model.local_write(NODE, race_addr, race_data, race_bytes);
    race_done = 1;
    race_due = NEVER;
  endfunction

  function automatic void finish_write(write_job_t job);
    logic [AXI_RESP_W-1:0] resp;
    longint unsigned low;
    longint unsigned high;
    bit perform;
    writes_seen++;
    low = NEVER;
    high = 0;
    for (int beat = 0; beat <= job.len; beat++) begin
      int unsigned lane_low;
      int unsigned lane_high;
      longint unsigned line;
      beat_lanes(job.addr, job.size, job.len, job.burst, beat, lane_low, lane_high, line);
      if (line + lane_low < low) low = line + lane_low;
      if (line + lane_high > high) high = line + lane_high;
    end
    resp = RESP_OKAY;
    perform = 1;
    if (job.lock) begin
      exclusive_writes++;
      if (exclusive_enable) begin
        if (reservations[job.id].valid && reservations[job.id].low <= low &&
            high <= reservations[job.id].high && !chance(exclusive_fail_pct)) begin
          resp = RESP_EXOKAY;
        end else begin
          perform = 0;
          exclusive_fails++;
          cover_hit("memory_exclusive_failed");
        end
        reservations[job.id].valid = 0;
      end
    end
    if (model.memory_resp(NODE, job.addr) != RESP_OKAY) begin
      resp = model.memory_resp(NODE, job.addr);
      perform = 0;
    end
    if (perform) begin
      for (int beat = 0; beat <= job.len; beat++) begin
        int unsigned lane_low;
        int unsigned lane_high;
        longint unsigned line;
        beat_lanes(job.addr, job.size, job.len, job.burst, beat, lane_low, lane_high, line);
        for (int lane = lane_low; lane <= lane_high; lane++)
          if (job.strb[beat][lane]) begin
            memories[NODE].poke(line + lane, job.data[beat][lane*8+:8]);
            if (line + lane == watch_addr)
              $display("[%0d] node %0d memory %h <= %h (AWID %h)", cycle, NODE, watch_addr,
                       job.data[beat][lane*8+:8], job.id);
          end
      end
      clear_overlapping(job.id, low, high);
    end
    b_jobs[job.id].push_back(ready_time(job.id, job.addr));
    b_resps[job.id].push_back(resp);
    b_in_hold[job.id].push_back(hold_low <= job.addr && job.addr <= hold_high);
    if (hold_low <= job.addr && job.addr <= hold_high) held_writes++;
  endfunction

  function automatic int pick_ready_id(bit for_r);
    int unsigned start;
    start = $urandom % ID_COUNT;
    for (int n = 0; n < ID_COUNT; n++) begin
      int unsigned id;
      id = (start + n) % ID_COUNT;
      if (for_r && read_jobs[id].size() != 0 && read_jobs[id][0].ready_at <= cycle &&
          !(hold_range && read_jobs[id][0].in_hold))
        return id;
      if (!for_r && b_jobs[id].size() != 0 && b_jobs[id][0] <= cycle &&
          !(hold_range && b_in_hold[id][0]))
        return id;
    end
    return -1;
  endfunction

  wire r_stall = o_rvalid && !i_rready;
  wire b_stall = o_bvalid && !i_bready;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      for (int id = 0; id < ID_COUNT; id++) begin
        read_jobs[id] = {};
        b_jobs[id] = {};
        b_resps[id] = {};
        b_in_hold[id] = {};
        reservations[id].valid = 0;
        last_ready[id] = 0;
      end
      write_jobs = {};
      r_locked = 0;
      r_beat = 0;
      open_reads = 0;
    end else begin
      if (race_due <= cycle) local_write();

      // requests
      if (i_arvalid && o_arready) start_read();
      if (i_awvalid && o_awready) begin
        write_job_t job;
        job.id = i_awid;
        job.addr = i_awaddr;
        job.len = i_awlen;
        job.size = i_awsize;
        job.burst = i_awburst;
        job.lock = i_awlock;
        job.beats_in = 0;
        write_jobs.push_back(job);
      end
      if (i_wvalid && o_wready) begin
        write_jobs[0].data.push_back(i_wdata);
        write_jobs[0].strb.push_back(i_wstrb);
        write_jobs[0].beats_in++;
        tb_check(i_wlast == (write_jobs[0].beats_in == write_jobs[0].len + 1),
                 $sformatf("node %0d manager: WLAST %0d on beat %0d of %0d", NODE, i_wlast,
                           write_jobs[0].beats_in, write_jobs[0].len + 1));
        if (write_jobs[0].beats_in == write_jobs[0].len + 1) begin
          finish_write(write_jobs[0]);
          void'(write_jobs.pop_front());
        end
      end
      // a stalled memory takes nothing and answers nothing
      if (stall) stall_cycles++;
      o_arready <= !stall && chance(ready_pct);
      o_awready <= !stall && chance(ready_pct);
      o_wready  <= !stall && (write_jobs.size() != 0) && chance(ready_pct) && !hold_wready;

      // read data
      if (o_rvalid && i_rready) begin
        read_jobs[r_current][0].sent++;
        if (read_jobs[r_current][0].sent == read_jobs[r_current][0].beats) begin
          void'(read_jobs[r_current].pop_front());
          r_locked = 0;
          open_reads--;
        end else begin
          r_locked = !interleave;
        end
      end
      if (!r_stall) begin
        int id;
        id = r_locked ? int'(r_current) : pick_ready_id(1);
        if (id >= 0 && !stall && chance(valid_pct)) begin
          if (id != r_current && read_jobs[r_current].size() != 0 &&
              read_jobs[r_current][0].sent != 0)
            cover_hit("memory_r_interleaved");
          r_current = id;
          r_beat    = read_jobs[id][0].sent;
          o_rvalid <= 1'b1;
          o_rid    <= M_ID_W'(id);
          o_rdata  <= read_jobs[id][0].data[r_beat];
          o_rresp  <= read_jobs[id][0].resp;
          o_rlast  <= (r_beat + 1 == read_jobs[id][0].beats);
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // write responses
      if (o_bvalid && i_bready) begin
        void'(b_jobs[o_bid].pop_front());
        void'(b_resps[o_bid].pop_front());
        void'(b_in_hold[o_bid].pop_front());
      end
      if (!b_stall) begin
        int id;
        id = pick_ready_id(0);
        if (id >= 0 && !stall && chance(valid_pct)) begin
          o_bvalid <= 1'b1;
          o_bid    <= M_ID_W'(id);
          o_bresp  <= b_resps[id][0];
          b_jobs[id][0] = NEVER - 1;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

  // manager port rules from the interface specification
  always @(posedge i_clk) begin
    if (i_rst_n && i_arvalid && o_arready) begin
      tb_check(i_arsize == 3'd7 && i_arburst == BURST_INCR,
               $sformatf("node %0d manager AR size %0d burst %0d", NODE, i_arsize, i_arburst));
      tb_check(i_arlen <= 1, $sformatf("node %0d manager AR with %0d beats", NODE, i_arlen + 1));
      tb_check(i_arlock ? (i_arid >= MID_ATOMIC_BASE && i_arid < MID_ATOMIC_BASE + ATOMIC_POOL) :
               (i_arid >= MID_READ_BASE && i_arid < MID_READ_BASE + IBC_IRT_ENTRIES),
               $sformatf("node %0d manager ARID %h lock %0d", NODE, i_arid, i_arlock));
      tb_check(i_araddr[BLOCK_OFS_W-1:0] + (i_arlen + 1) * 128 <= BLOCK_BYTES + i_araddr[6:0],
               $sformatf("node %0d manager AR crosses a 256-byte block at %h", NODE, i_araddr));
    end
    if (i_rst_n && i_awvalid && o_awready) begin
      tb_check(i_awsize == 3'd7 && i_awburst == BURST_INCR,
               $sformatf("node %0d manager AW size %0d burst %0d", NODE, i_awsize, i_awburst));
      tb_check(i_awlen <= 1, $sformatf("node %0d manager AW with %0d beats", NODE, i_awlen + 1));
      // an atomic falls back to a normal write when exclusives are not supported
      tb_check((i_awid >= MID_ATOMIC_BASE && i_awid < MID_ATOMIC_BASE + ATOMIC_POOL) ||
               (!i_awlock && (peer_id < 0 || i_awid == MID_WRITE_BASE + M_ID_W'(peer_id))),
               $sformatf("node %0d manager AWID %h lock %0d", NODE, i_awid, i_awlock));
    end
  end

  // request channels held until accepted
  localparam int AR_BITS = M_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1;
  localparam int W_BITS = AXI_DATA_W + AXI_STRB_W + 1;

  wire [AR_BITS-1:0] ar_bits = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock};
  wire [AR_BITS-1:0] aw_bits = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock};
  wire [W_BITS-1:0] w_bits = {i_wdata, i_wstrb, i_wlast};

  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [AR_BITS-1:0] ar_bits_q;
  logic [AR_BITS-1:0] aw_bits_q;
  logic [W_BITS-1:0] w_bits_q;

  always @(posedge i_clk) begin
    ar_wait_q <= i_arvalid && !o_arready;
    aw_wait_q <= i_awvalid && !o_awready;
    w_wait_q  <= i_wvalid && !o_wready;
    ar_bits_q <= ar_bits;
    aw_bits_q <= aw_bits;
    w_bits_q  <= w_bits;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_wait_q |-> i_arvalid && ar_bits == ar_bits_q)
  else tb_fault($sformatf("m_ar_unstable_%0d", NODE),
                $sformatf("node %0d: manager AR dropped or changed before ARREADY", NODE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_wait_q |-> i_awvalid && aw_bits == aw_bits_q)
  else tb_fault($sformatf("m_aw_unstable_%0d", NODE),
                $sformatf("node %0d: manager AW dropped or changed before AWREADY", NODE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_wait_q |-> i_wvalid && w_bits == w_bits_q)
  else tb_fault($sformatf("m_w_unstable_%0d", NODE),
                $sformatf("node %0d: manager W dropped or changed before WREADY", NODE));

endmodule
