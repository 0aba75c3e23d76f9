module acg_tb_channel
  import acg_pkg::*;
  import acg_tb_pkg::*;
#(
    parameter int DIRECTION = 0
) (
    input  logic              i_clk,
    input  logic              i_src_rst_n,
    input  logic              i_dst_rst_n,
    input  logic              i_valid,
    input  logic [BEAT_W-1:0] i_data,
    input  logic              i_last,
    output logic              o_valid,
    output logic [BEAT_W-1:0] o_data,
    output logic              o_last,
    output logic              o_fec_err
);

  typedef struct {
    longint unsigned due;
    logic [BEAT_W-1:0] data;
    logic last;
    logic fec;
  } beat_entry_t;

  // knobs, all off by default
  int unsigned delay;
  int unsigned extra_delay;
  int unsigned drop_pct;
  int unsigned flip_pct;
  int unsigned fec_pct;
  int unsigned dup_pct;

  beat_entry_t line[$];
  beat_entry_t held;
  bit holding;
  bit drop_flit;
  bit dup_flit;
  bit fec_flit;
  int unsigned flip_beat;
  int unsigned flits_in;
  int unsigned flits_dropped;
  int unsigned flits_flipped;
  int unsigned flits_fec;
  int unsigned flits_duplicated;
  int unsigned beats_out;
  int unsigned flits_truncated;
  bit first_in_reset;

  initial begin
    delay = 100;
    extra_delay = 0;
    drop_pct = 0;
    flip_pct = 0;
    fec_pct = 0;
    dup_pct = 0;
    holding = 0;
    drop_flit = 0;
    dup_flit = 0;
    fec_flit = 0;
    flip_beat = 0;
    flits_in = 0;
    flits_dropped = 0;
    flits_flipped = 0;
    flits_fec = 0;
    flits_duplicated = 0;
    beats_out = 0;
    flits_truncated = 0;
    first_in_reset = 0;
  end

  function automatic void push(beat_entry_t entry);
    longint unsigned due;
    due = cycle + delay + extra_delay;
    if (line.size() != 0 && line[line.size()-1].due >= due) due = line[line.size()-1].due + 1;
    entry.due = due;
    line.push_back(entry);
  endfunction

  always @(posedge i_clk) begin
    // a sender reset between the two beats leaves half a flit on the wire
    if (!i_src_rst_n && holding) begin
      holding = 0;
      flits_truncated++;
    end
    if (i_valid) begin
      beat_entry_t entry;
      entry.data = i_data;
      entry.last = i_last;
      entry.fec = 1'b0;

      // impairments are chosen per flit at its first beat
      if (!holding) begin
        drop_flit = chance(drop_pct);
        dup_flit = chance(dup_pct);
        flip_beat = chance(flip_pct) ? 1 + ($urandom % 2) : 0;
        fec_flit = chance(fec_pct);
      end
      if (flip_beat == (i_last ? 2 : 1)) begin
        int unsigned position;
        position = $urandom % BEAT_W;
        entry.data[position] = ~entry.data[position];
      end
      if (i_last && fec_flit) entry.fec = 1'b1;
      if (!drop_flit) push(entry);

      if (!i_last) begin
        held = entry;
        holding = 1;
      end else begin
        flits_in++;
        holding = 0;
        if (drop_flit) flits_dropped++;
        if (flip_beat != 0) flits_flipped++;
        if (fec_flit) flits_fec++;
        if (dup_flit && !drop_flit) begin
          flits_duplicated++;
          push(held);
          push(entry);
        end
      end
    end

    if (line.size() != 0 && line[0].due <= cycle) begin
      beat_entry_t entry;
      entry = line.pop_front();
      // a receiver reset that ends between the two beats cuts the flit as well
      if (!entry.last) first_in_reset = !i_dst_rst_n;
      else if (first_in_reset && i_dst_rst_n) flits_truncated++;
      o_valid   <= 1'b1;
      o_data    <= entry.data;
      o_last    <= entry.last;
      o_fec_err <= entry.fec;
      beats_out++;
    end else begin
      o_valid   <= 1'b0;
      o_fec_err <= 1'b0;
    end
  end

  initial begin
    o_valid = 1'b0;
    o_data = '0;
    o_last = 1'b0;
    o_fec_err = 1'b0;
  end

endmodule
