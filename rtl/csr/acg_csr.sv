module acg_csr
  import acg_pkg::*;
#(
    localparam int unsigned APB_ADDR_W = 12,
    localparam int unsigned APB_DATA_W = 32,
    localparam int unsigned APB_STRB_W = APB_DATA_W / 8
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_apb_psel,
    input  logic                                               i_apb_penable,
    input  logic                                               i_apb_pwrite,
    input  logic            [     APB_ADDR_W-1:0]              i_apb_paddr,
    input  logic            [     APB_DATA_W-1:0]              i_apb_pwdata,
    input  logic            [     APB_STRB_W-1:0]              i_apb_pstrb,
    input  logic            [                2:0]              i_apb_pprot,
    output logic            [     APB_DATA_W-1:0]              o_apb_prdata,
    output logic                                               o_apb_pready,
    output logic                                               o_apb_pslverr,
    output csr_cfg_t                                           o_cfg,
    output window_t         [    NUM_WINDOWS-1:0]              o_windows,
    output logic            [    NUM_SOURCES-1:0][ADMIT_W-1:0] o_admit_limit,
    output dst_limit_t      [      NUM_NODES-1:0]              o_dst_limit,
    output hold_limit_t     [    NUM_SOURCES-1:0]              o_hold_limit,
    input  csr_event_t                                         i_events,
    input  err_report_vec_t                                    i_err,
    input  logic            [NUM_ERR_CLASSES-1:0]              i_err_second,
    input  logic            [    NUM_SOURCES-1:0]              i_admit_stall,
    input  width_e                                             i_width,
    input  logic                                               i_link_up,
    input  logic                                               i_lanes_up,
    output logic                                               o_irq
);

  localparam int unsigned WIN_FIELD_W = ADDR_W - WINDOW_LSB;
  localparam int unsigned WIN_HI_W = WIN_FIELD_W - APB_DATA_W;
  localparam int unsigned IRQ_W = 14;

  // register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_GRANT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADMIT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_DST_LIMIT = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_LIMIT = 12'h300;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG = 12'h800;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 12'hA00;
  localparam logic [APB_ADDR_W-1:0] ADDR_STALL = 12'hB00;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4143_0100;

  // 256-byte pages
  localparam logic [3:0] PAGE_MAIN = ADDR_ID[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_ADMIT = ADDR_ADMIT[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_DST_LIMIT = ADDR_DST_LIMIT[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_HOLD_LIMIT = ADDR_HOLD_LIMIT[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_WIN = ADDR_WIN[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_LOG = ADDR_LOG[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_COUNT = ADDR_COUNT[APB_ADDR_W-1:8];
  localparam logic [3:0] PAGE_STALL = ADDR_STALL[APB_ADDR_W-1:8];

  // error logs: 8 words per class, ERR_INFO then the data words
  localparam int unsigned ERR_WORDS = SLOT_W / APB_DATA_W;
  localparam int unsigned LOG_INDEX_W = 4;
  localparam int unsigned LOG_WORD_W = 3;
  localparam int unsigned COUNT_INDEX_W = 6;

  // event counters at ADDR_COUNT, in address order
  typedef enum int unsigned {
    C_FLIT_TX_PAYLOAD,
    C_FLIT_TX_CONTROL,
    C_FLIT_TX_INIT,
    C_FLIT_RX_PAYLOAD,
    C_FLIT_RX_CONTROL,
    C_FLIT_RX_INIT,
    C_REPLAYS,
    C_NAKS_SENT,
    C_NAKS_RECEIVED,
    C_CRC_ERRORS,
    C_TIMEOUTS,
    C_LATE_RESPONSES,
    C_WIDTH_CHANGES,
    C_CYCLES_X4,
    C_CYCLES_X2,
    C_CYCLES_X1,
    C_CYCLES_IDLE,
    C_RSP_DROPPED,
    NUM_COUNTERS
  } counter_e;

  // plain read-write registers
  typedef enum int unsigned {
    R_CTRL,
    R_GRANT_REQ_HDR,
    R_GRANT_REQ_DATA,
    R_GRANT_RSP_HDR,
    R_GRANT_RSP_DATA,
    R_TAG_TIMEOUT,
    R_REPLAY_TIMEOUT,
    R_REPLAY_LIMIT,
    R_ACK_DELAY,
    R_CTRL_INTERVAL,
    R_RSP_GRANT_LIMIT,
    R_ATOMIC_RETRY_LIMIT,
    R_IRQ_ENABLE,
    R_PM_CTRL,
    R_PM_WINDOW,
    R_PM_THRESHOLD,
    R_PM_BACKLOG,
    R_PM_DWELL,
    R_PM_IDLE,
    NUM_RW
  } rw_reg_e;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] reset;
    logic [APB_DATA_W-1:0] mask;
  } rw_desc_t;

  function automatic rw_desc_t rw_desc(input rw_reg_e index);
    case (index)
      R_CTRL: return '{12'h004, 32'd0, 32'h0000_3F01};
      R_GRANT_REQ_HDR: return '{12'h010, 32'(GRANT_REQ_HDR), 32'h0000_0FFF};
      R_GRANT_REQ_DATA: return '{12'h014, 32'(GRANT_REQ_DATA), 32'h0000_0FFF};
      R_GRANT_RSP_HDR: return '{12'h018, 32'(GRANT_RSP_HDR), 32'h0000_0FFF};
      R_GRANT_RSP_DATA: return '{12'h01C, 32'(GRANT_RSP_DATA), 32'h0000_0FFF};
      R_TAG_TIMEOUT: return '{12'h020, 32'd0, 32'h0000_FFFF};
      R_REPLAY_TIMEOUT: return '{12'h024, 32'd1024, 32'h0000_FFFF};
      R_REPLAY_LIMIT: return '{12'h028, 32'd16, 32'h0000_00FF};
      R_ACK_DELAY: return '{12'h02C, 32'd16, 32'h0000_00FF};
      R_CTRL_INTERVAL: return '{12'h030, 32'd64, 32'h0000_00FF};
      R_RSP_GRANT_LIMIT: return '{12'h034, 32'd8, 32'h0000_00FF};
      R_ATOMIC_RETRY_LIMIT: return '{12'h038, 32'd4, 32'h0000_000F};
      R_IRQ_ENABLE: return '{12'h044, 32'd0, 32'h0000_3FFF};
      R_PM_CTRL: return '{12'h048, 32'h0000_0002, 32'h0000_0073};
      R_PM_WINDOW: return '{12'h04C, 32'd1024, 32'h0000_FFFF};
      R_PM_THRESHOLD: return '{12'h050, {16'd448, 16'd224}, 32'hFFFF_FFFF};
      R_PM_BACKLOG: return '{12'h054, 32'd128, 32'h0000_00FF};
      R_PM_DWELL: return '{12'h058, 32'd2048, 32'h0000_FFFF};
      R_PM_IDLE: return '{12'h05C, 32'd4, 32'h0000_00FF};
      default: return '0;
    endcase
  endfunction

  // window words
  typedef enum logic [1:0] {
    WIN_BASE_LO = 2'd0,
    WIN_BASE_HI = 2'd1,
    WIN_MASK_LO = 2'd2,
    WIN_MASK_HI = 2'd3
  } win_reg_e;

  localparam int unsigned WIN_DST_LSB = 8;
  localparam int unsigned WIN_ENABLE_BIT = 31;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_word,
                                                  input logic [APB_DATA_W-1:0] new_word,
                                                  input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] result;
    for (int unsigned lane = 0; lane < APB_STRB_W; lane++) begin
      result[lane*8+:8] = strobe[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
    end
    return result;
  endfunction

  // limit tables: count in bits 9:0, second count in bits 23:16
  function automatic logic [APB_DATA_W-1:0] limit_word(input logic [9:0] low,
                                                       input logic [7:0] high);
    return {8'd0, high, 6'd0, low};
  endfunction

  logic                                                               ready_r;
  logic                                                               setup;
  logic                                                               write_access;
  logic                                                               in_grant;
  logic                                                               grant_locked;
  logic                                                               write_allowed;
  logic        [     APB_ADDR_W-1:0]                                  word_addr;
  logic        [                3:0]                                  page;
  logic                                                               in_admit;
  logic                                                               in_dst_limit;
  logic                                                               in_hold_limit;
  logic                                                               in_window;
  logic                                                               in_log;
  logic                                                               in_count;
  logic                                                               in_stall;
  logic        [       WINDOW_W-1:0]                                  window_index;
  win_reg_e                                                           window_reg;
  logic        [         NODE_W-1:0]                                  admit_index;
  logic        [    LOG_INDEX_W-1:0]                                  log_index;
  logic        [     LOG_WORD_W-1:0]                                  log_word;
  logic        [  COUNT_INDEX_W-1:0]                                  count_index;
  logic        [     APB_DATA_W-1:0]                                  read_word;
  logic                                                               read_hit;
  logic        [     APB_DATA_W-1:0]                                  prdata_r;
  logic                                                               pslverr_r;

  logic        [         NUM_RW-1:0][ APB_DATA_W-1:0]                 rw_r;
  logic        [         NUM_RW-1:0]                                  rw_write;
  logic        [          IRQ_W-1:0]                                  irq_status_r;
  logic        [          IRQ_W-1:0]                                  irq_status_nxt;
  logic        [          IRQ_W-1:0]                                  irq_set;
  logic        [          IRQ_W-1:0]                                  irq_clear;
  logic        [    NUM_SOURCES-1:0][    ADMIT_W-1:0]                 admit_r;
  dst_limit_t  [      NUM_NODES-1:0]                                  dst_limit_r;
  hold_limit_t [    NUM_SOURCES-1:0]                                  hold_limit_r;

  logic        [NUM_ERR_CLASSES-1:0][ APB_DATA_W-1:0]                 log_info;
  logic        [NUM_ERR_CLASSES-1:0][  ERR_WORDS-1:0][APB_DATA_W-1:0] log_data;
  logic        [NUM_ERR_CLASSES-1:0]                                  log_clear;
  logic        [   NUM_COUNTERS-1:0]                                  count_increment;
  logic                                                               count_clear;
  logic                                                               stall_clear;
  logic        [     APB_DATA_W-1:0]                                  count_word;
  logic        [     APB_DATA_W-1:0]                                  stall_word;

  logic        [    NUM_WINDOWS-1:0][WIN_FIELD_W-1:0]                 win_base_r;
  logic        [    NUM_WINDOWS-1:0][WIN_FIELD_W-1:0]                 win_mask_r;
  logic        [    NUM_WINDOWS-1:0][     NODE_W-1:0]                 win_dst_r;
  logic        [    NUM_WINDOWS-1:0]                                  win_enable_r;
  logic        [    NUM_WINDOWS-1:0][            3:0][APB_DATA_W-1:0] win_words;

  // apb phases
  assign setup = i_apb_psel && !i_apb_penable;
  assign write_access = i_apb_psel && i_apb_penable && i_apb_pwrite && ready_r;
  assign o_apb_pready = ready_r;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // address decode, by 256-byte page
  assign word_addr = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign page = word_addr[APB_ADDR_W-1:8];
  assign admit_index = word_addr[2+:NODE_W];
  assign window_index = word_addr[4+:WINDOW_W];
  assign window_reg = win_reg_e'(word_addr[3:2]);
  assign log_index = word_addr[5+:LOG_INDEX_W];
  assign log_word = word_addr[2+:LOG_WORD_W];
  assign count_index = word_addr[2+:COUNT_INDEX_W];
  assign in_admit = (page == PAGE_ADMIT);
  assign in_dst_limit = (page == PAGE_DST_LIMIT);
  assign in_hold_limit = (page == PAGE_HOLD_LIMIT);
  assign in_window = (page[3:2] == PAGE_WIN[3:2]);
  assign in_stall = (page == PAGE_STALL);

  assign in_log = (page[3:1] == PAGE_LOG[3:1]) && (log_index < LOG_INDEX_W'(NUM_ERR_CLASSES)) &&
      (log_word <= LOG_WORD_W'(ERR_WORDS));
  assign in_count = (page == PAGE_COUNT) && (count_index < COUNT_INDEX_W'(NUM_COUNTERS));

  // The four GRANT_* words refuse writes while CTRL.LINK_EN is set, because the peer keeps the
  // grant it received at initialization and the credit check would no longer match it.
  assign in_grant = (word_addr[APB_ADDR_W-1:4] == ADDR_GRANT[APB_ADDR_W-1:4]);
  assign grant_locked = rw_r[R_CTRL][0] && in_grant;
  assign write_allowed = write_access && !grant_locked;

  // read mux, sampled in the setup phase
  always_comb begin
    read_word = '0;
    read_hit  = 1'b0;
    case (page)
      PAGE_MAIN: begin
        for (int unsigned index = 0; index < NUM_RW; index++) begin
          if (word_addr == rw_desc(rw_reg_e'(index)).addr) begin
            read_word = rw_r[index];
            read_hit  = 1'b1;
          end
        end
        if (word_addr == ADDR_ID) begin
          read_word = ID_VALUE;
          read_hit  = 1'b1;
        end
        if (word_addr == ADDR_STATUS) begin
          read_word = APB_DATA_W'({i_lanes_up, i_width, i_link_up});
          read_hit  = 1'b1;
        end
        if (word_addr == ADDR_IRQ_STATUS) begin
          read_word = APB_DATA_W'(irq_status_r);
          read_hit  = 1'b1;
        end
      end
      PAGE_ADMIT: begin
        read_word = APB_DATA_W'(admit_r[admit_index]);
        read_hit  = 1'b1;
      end
      PAGE_DST_LIMIT: begin
        read_word = limit_word(dst_limit_r[admit_index].req, dst_limit_r[admit_index].write);
        read_hit  = 1'b1;
      end
      PAGE_HOLD_LIMIT: begin
        read_word = limit_word(hold_limit_r[admit_index].hdr, hold_limit_r[admit_index].granule);
        read_hit  = 1'b1;
      end
      PAGE_WIN, PAGE_WIN + 4'd1, PAGE_WIN + 4'd2, PAGE_WIN + 4'd3: begin
        read_word = win_words[window_index][window_reg];
        read_hit  = 1'b1;
      end
      PAGE_LOG, PAGE_LOG + 4'd1: begin
        if (in_log) begin
          read_word = (log_word == '0) ? log_info[log_index] :
              log_data[log_index][$clog2(ERR_WORDS)'(log_word-1'b1)];
          read_hit = 1'b1;
        end
      end
      PAGE_COUNT: begin
        read_word = count_word;
        read_hit  = in_count;
      end
      PAGE_STALL: begin
        read_word = stall_word;
        read_hit  = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r   <= 1'b0;
      pslverr_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      if (setup) pslverr_r <= !read_hit || (i_apb_pwrite && grant_locked);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prdata_r <= '0;
    else if (setup && !i_apb_pwrite) prdata_r <= read_word;
  end

  // read-write registers
  for (genvar index = 0; index < NUM_RW; index++) begin : g_rw
    localparam rw_desc_t DESC = rw_desc(rw_reg_e'(index));

    logic [APB_DATA_W-1:0] written;
    logic [APB_DATA_W-1:0] stored;

    assign rw_write[index] = write_allowed && (word_addr == DESC.addr);
    assign written         = merge(rw_r[index], i_apb_pwdata, i_apb_pstrb) & DESC.mask;

    // A grant is held to its pool, so a peer that keeps to it can overrun nothing, and to at
    // least 1, so no channel stops for a whole link session.
    if ((index >= R_GRANT_REQ_HDR) && (index <= R_GRANT_RSP_DATA)) begin : g_grant
      localparam logic [APB_DATA_W-1:0] POOL =
          (index == R_GRANT_REQ_HDR) ? APB_DATA_W'(IBC_HDR_ENTRIES) :
          (index == R_GRANT_REQ_DATA) ? APB_DATA_W'(IBC_GRANULES) :
          (index == R_GRANT_RSP_HDR) ? APB_DATA_W'(NUM_TAGS) : APB_DATA_W'(ROB_GRANULES);

      always_comb begin
        if (written > POOL) stored = POOL;
        else if (written == '0) stored = APB_DATA_W'(1);
        else stored = written;
      end
    end else begin : g_plain
      assign stored = written;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rw_r[index] <= DESC.reset;
      end else if (rw_write[index]) begin
        rw_r[index] <= stored;
      end
    end
  end

  // interrupt status, write one to clear
  assign irq_set = {
    i_events.rsp_dropped,
    i_events.axi_protocol,
    i_events.credit_overflow,
    i_events.slverr_tx,
    i_events.decerr_tx,
    i_events.replay_limit,
    i_events.nak_tx,
    i_events.hold_excess,
    i_events.malformed,
    i_events.late_response,
    i_events.tag_timeout,
    i_events.peer_reset,
    i_events.link_down,
    i_events.crc_error
  };
  assign irq_clear = (write_access && (word_addr == ADDR_IRQ_STATUS)) ? IRQ_W'(merge(
      '0, i_apb_pwdata, i_apb_pstrb
  )) : '0;

  // an event in the cycle of its clear stays set
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_status_r <= '0;
    else irq_status_r <= irq_status_nxt;
  end

  assign o_irq = |(irq_status_r & rw_r[R_IRQ_ENABLE][IRQ_W-1:0]);

  // error logs, each emptied by any write to its ERR_INFO
  for (genvar class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin : g_log
    assign log_clear[class_index] = write_access && in_log &&
        (log_index == LOG_INDEX_W'(class_index)) && (log_word == '0);

    acg_csr_log u_log (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_report(i_err[class_index]),
        .i_second(i_err_second[class_index]),
        .i_clear (log_clear[class_index]),
        .o_info  (log_info[class_index]),
        .o_data  (log_data[class_index])
    );
  end

  // event counters
  assign count_clear                        = write_access && in_count;
  assign stall_clear                        = write_access && in_stall;

  assign count_increment[C_FLIT_TX_PAYLOAD] = i_events.flit_tx_payload;
  assign count_increment[C_FLIT_TX_CONTROL] = i_events.flit_tx_control;
  assign count_increment[C_FLIT_TX_INIT]    = i_events.flit_tx_init;
  assign count_increment[C_FLIT_RX_PAYLOAD] = i_events.flit_rx_payload;
  assign count_increment[C_FLIT_RX_CONTROL] = i_events.flit_rx_control;
  assign count_increment[C_FLIT_RX_INIT]    = i_events.flit_rx_init;
  assign count_increment[C_REPLAYS]         = i_events.replay;
  assign count_increment[C_NAKS_SENT]       = i_events.nak_tx;
  assign count_increment[C_NAKS_RECEIVED]   = i_events.nak_rx;
  assign count_increment[C_CRC_ERRORS]      = i_events.crc_error;
  assign count_increment[C_TIMEOUTS]        = i_events.tag_timeout;
  assign count_increment[C_LATE_RESPONSES]  = i_events.late_response;
  assign count_increment[C_WIDTH_CHANGES]   = i_events.width_change;
  assign count_increment[C_CYCLES_X4]       = i_link_up && (i_width == WIDTH_X4);
  assign count_increment[C_CYCLES_X2]       = i_link_up && (i_width == WIDTH_X2);
  assign count_increment[C_CYCLES_X1]       = i_link_up && (i_width == WIDTH_X1);
  assign count_increment[C_CYCLES_IDLE]     = i_link_up && (i_width == WIDTH_IDLE);
  assign count_increment[C_RSP_DROPPED]     = i_events.rsp_dropped;

  acg_csr_count #(
      .COUNT  (NUM_COUNTERS),
      .INDEX_W(COUNT_INDEX_W)
  ) u_count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_increment  (count_increment),
      .i_clear      (count_clear),
      .i_clear_index(count_index),
      .i_read_index (count_index),
      .o_read_word  (count_word)
  );

  // admission stall cycles per source
  acg_csr_count #(
      .COUNT  (NUM_SOURCES),
      .INDEX_W(COUNT_INDEX_W)
  ) u_stall (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_increment  (i_admit_stall),
      .i_clear      (stall_clear),
      .i_clear_index(count_index),
      .i_read_index (count_index),
      .o_read_word  (stall_word)
  );

  // admission limits
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_admit
    logic admit_write;

    assign admit_write = write_access && in_admit && (admit_index == NODE_W'(source));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        admit_r[source] <= ADMIT_W'(128);
      end else if (admit_write && i_apb_pstrb[0]) begin
        admit_r[source] <= i_apb_pwdata[ADMIT_W-1:0];
      end
    end
  end

  // window table
  for (genvar window = 0; window < NUM_WINDOWS; window++) begin : g_window
    logic [3:0][APB_STRB_W-1:0] byte_write;

    assign win_words[window][WIN_BASE_LO] = win_base_r[window][APB_DATA_W-1:0];
    assign win_words[window][WIN_BASE_HI] = {
      win_enable_r[window],
      (WIN_ENABLE_BIT - WIN_DST_LSB - NODE_W)'(0),
      win_dst_r[window],
      (WIN_DST_LSB - WIN_HI_W)'(0),
      win_base_r[window][WIN_FIELD_W-1:APB_DATA_W]
    };
    assign win_words[window][WIN_MASK_LO] = win_mask_r[window][APB_DATA_W-1:0];
    assign win_words[window][WIN_MASK_HI] =
        APB_DATA_W'(win_mask_r[window][WIN_FIELD_W-1:APB_DATA_W]);

    // byte enables from PSTRB
    for (genvar word = 0; word < 4; word++) begin : g_word
      logic word_write;

      assign word_write = write_access && in_window && (window_index == WINDOW_W'(window)) &&
          (window_reg == win_reg_e'(word));
      assign byte_write[word] = word_write ? i_apb_pstrb : '0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        win_base_r[window]   <= '0;
        win_mask_r[window]   <= '0;
        win_dst_r[window]    <= '0;
        win_enable_r[window] <= 1'b0;
      end else begin
        for (int unsigned lane = 0; lane < APB_STRB_W; lane++) begin
          if (byte_write[WIN_BASE_LO][lane]) begin
            win_base_r[window][lane*8+:8] <= i_apb_pwdata[lane*8+:8];
          end
          if (byte_write[WIN_MASK_LO][lane]) begin
            win_mask_r[window][lane*8+:8] <= i_apb_pwdata[lane*8+:8];
          end
        end
        if (byte_write[WIN_BASE_HI][0]) begin
          win_base_r[window][WIN_FIELD_W-1:APB_DATA_W] <= i_apb_pwdata[WIN_HI_W-1:0];
        end
        if (byte_write[WIN_BASE_HI][WIN_DST_LSB/8]) begin
          win_dst_r[window] <= i_apb_pwdata[WIN_DST_LSB+:NODE_W];
        end
        if (byte_write[WIN_BASE_HI][WIN_ENABLE_BIT/8]) begin
          win_enable_r[window] <= i_apb_pwdata[WIN_ENABLE_BIT];
        end
        if (byte_write[WIN_MASK_HI][0]) begin
          win_mask_r[window][WIN_FIELD_W-1:APB_DATA_W] <= i_apb_pwdata[WIN_HI_W-1:0];
        end
      end
    end

    assign o_windows[window] = '{
            enable: win_enable_r[window],
            dst: win_dst_r[window],
            mask: win_mask_r[window],
            base: win_base_r[window]
        };
  end

  assign o_admit_limit = admit_r;

  // requester limits per destination and completer hold limits per source
  for (genvar node = 0; node < NUM_NODES; node++) begin : g_limit
    logic dst_write;
    logic hold_write;

    assign dst_write  = write_access && in_dst_limit && (admit_index == NODE_W'(node));
    assign hold_write = write_access && in_hold_limit && (admit_index == NODE_W'(node));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dst_limit_r[node] <= '{
            write: WR_LIMIT_W'(DST_WRITE_LIMIT),
            req: REQ_LIMIT_W'(DST_REQ_LIMIT)
        };
        hold_limit_r[node] <= '{
            granule: HOLD_GRANULE_W'(HOLD_GRANULE_LIMIT),
            hdr: HOLD_HDR_W'(HOLD_HDR_LIMIT)
        };
      end else begin
        if (dst_write && i_apb_pstrb[0]) dst_limit_r[node].req[7:0] <= i_apb_pwdata[7:0];
        if (dst_write && i_apb_pstrb[1]) begin
          dst_limit_r[node].req[REQ_LIMIT_W-1:8] <= i_apb_pwdata[REQ_LIMIT_W-1:8];
        end
        if (dst_write && i_apb_pstrb[2]) dst_limit_r[node].write <= i_apb_pwdata[16+:WR_LIMIT_W];
        if (hold_write && i_apb_pstrb[0]) hold_limit_r[node].hdr[7:0] <= i_apb_pwdata[7:0];
        if (hold_write && i_apb_pstrb[1]) begin
          hold_limit_r[node].hdr[HOLD_HDR_W-1:8] <= i_apb_pwdata[HOLD_HDR_W-1:8];
        end
        if (hold_write && i_apb_pstrb[2]) begin
          hold_limit_r[node].granule <= i_apb_pwdata[16+:HOLD_GRANULE_W];
        end
      end
    end
  end

  assign o_dst_limit  = dst_limit_r;
  assign o_hold_limit = hold_limit_r;

  // configuration outputs
  always_comb begin
    o_cfg                    = '0;
    o_cfg.link_enable        = rw_r[R_CTRL][0];
    o_cfg.node_id            = rw_r[R_CTRL][8+:NODE_W];
    o_cfg.grant[CR_REQ_HDR]  = rw_r[R_GRANT_REQ_HDR][CREDIT_W-1:0];
    o_cfg.grant[CR_REQ_DATA] = rw_r[R_GRANT_REQ_DATA][CREDIT_W-1:0];
    o_cfg.grant[CR_RSP_HDR]  = rw_r[R_GRANT_RSP_HDR][CREDIT_W-1:0];
    o_cfg.grant[CR_RSP_DATA] = rw_r[R_GRANT_RSP_DATA][CREDIT_W-1:0];
    o_cfg.tag_timeout        = rw_r[R_TAG_TIMEOUT][15:0];
    o_cfg.replay_timeout     = rw_r[R_REPLAY_TIMEOUT][15:0];
    o_cfg.replay_limit       = rw_r[R_REPLAY_LIMIT][7:0];
    o_cfg.ack_delay          = rw_r[R_ACK_DELAY][7:0];
    o_cfg.ctrl_interval      = rw_r[R_CTRL_INTERVAL][7:0];
    o_cfg.rsp_grant_limit    = rw_r[R_RSP_GRANT_LIMIT][7:0];
    o_cfg.atomic_retry_limit = rw_r[R_ATOMIC_RETRY_LIMIT][3:0];
    o_cfg.pm.predict_enable  = rw_r[R_PM_CTRL][0];
    o_cfg.pm.idle_enable     = rw_r[R_PM_CTRL][1];
    o_cfg.pm.force_enable    = rw_r[R_PM_CTRL][4];
    o_cfg.pm.force_width     = width_e'(rw_r[R_PM_CTRL][6:5]);
    o_cfg.pm.window          = rw_r[R_PM_WINDOW][15:0];
    o_cfg.pm.lower           = rw_r[R_PM_THRESHOLD][15:0];
    o_cfg.pm.upper           = rw_r[R_PM_THRESHOLD][31:16];
    o_cfg.pm.backlog         = rw_r[R_PM_BACKLOG][7:0];
    o_cfg.pm.dwell           = rw_r[R_PM_DWELL][15:0];
    o_cfg.pm.idle_windows    = rw_r[R_PM_IDLE][7:0];
  end

  // PPROT is not checked
  logic unused;
  assign unused = ^{i_apb_pprot, i_apb_paddr[1:0]};

`ifndef SYNTHESIS
  logic [APB_ADDR_W+APB_DATA_W+APB_STRB_W:0] request;
  logic [APB_ADDR_W+APB_DATA_W+APB_STRB_W:0] request_q;
  logic ready_q;
  logic setup_q;
  logic penable_q;
  logic irq_clear_write;

  assign request         = {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb};
  assign irq_clear_write = write_access && (word_addr == ADDR_IRQ_STATUS);

  always_ff @(posedge i_clk) begin
    ready_q   <= i_rst_n;
    setup_q   <= setup;
    penable_q <= i_apb_penable;
    request_q <= request;
  end

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_apb_psel && i_apb_penable);
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_q && i_apb_penable && !penable_q |-> setup_q);
  a_access_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && o_apb_pready |=> !i_apb_penable);
  a_stable_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_q && i_apb_psel && i_apb_penable |-> request == request_q);
  a_zero_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_q && i_apb_psel && i_apb_penable |-> o_apb_pready);
  a_grant_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.link_enable |=> $stable(
      o_cfg.grant
  ));
  a_grant_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cfg.grant[CR_REQ_HDR] inside {[1 : IBC_HDR_ENTRIES]} &&
      o_cfg.grant[CR_REQ_DATA] inside {[1 : IBC_GRANULES]} &&
      o_cfg.grant[CR_RSP_HDR] inside {[1 : NUM_TAGS]} &&
      o_cfg.grant[CR_RSP_DATA] inside {[1 : ROB_GRANULES]});
  a_irq_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !irq_clear_write |-> (irq_status_nxt & irq_status_r) == irq_status_r);
`endif

endmodule
