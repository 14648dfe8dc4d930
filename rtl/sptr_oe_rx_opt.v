// MSS option walker over the TCP option bytes of a received frame.
module sptr_oe_rx_opt (
    input wire clk,
    input wire rst_n,

    input wire [63:0] opt_data,
    input wire        opt_frame_start,  // beat 0 of a frame
    input wire        opt_len_load,     // beat 5, with the option length
    input wire [ 5:0] opt_len_in,
    input wire [ 5:0] opt_beat,         // one-hot, beats 6 to 11

    output wire        opt_mss_found,
    output wire [15:0] opt_mss
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam OPT_BYTES = 42;  // 40 option bytes and the rest of the last capture
  localparam OPT_PTR_W = 6;
  localparam OPT_REACH_W = (8 << OPT_PTR_W) + 56;

  // MSS OPTION
  // A walker takes one option per cycle, after up to three NOPs, from the captured option
  // bytes as they arrive. It stops at the end of the options, at MSS or at a malformed
  // option. An MSS it has not reached when the frame's fate is taken counts as absent.
  reg  [OPT_BYTES*8-1:0] opt_bytes;
  reg  [  OPT_PTR_W-1:0] opt_len;
  reg  [  OPT_PTR_W-1:0] opt_avail;  // option bytes captured
  reg  [  OPT_PTR_W-1:0] opt_ptr;
  reg                    opt_done;
  reg                    mss_found;
  reg  [           15:0] mss_value;
  wire [OPT_REACH_W-1:0] opt_reach;  // every pointer value reads inside it
  wire [           55:0] opt_window;
  wire [            2:0] opt_nop;
  wire [            1:0] opt_skip;
  wire [  OPT_PTR_W-1:0] opt_at;  // first byte after the skipped NOPs
  wire [           31:0] opt_head;
  wire [            7:0] opt_kind;
  wire [            7:0] opt_size;
  wire [            8:0] opt_next;
  wire                   opt_at_end;
  wire                   opt_have_kind;
  wire                   opt_have_size;
  wire                   opt_have_value;
  wire [           15:0] step_value;
  reg                    step_done;
  reg                    step_found;
  reg                    step_move;
  reg  [  OPT_PTR_W-1:0] step_ptr;

  assign opt_reach  = {{(OPT_REACH_W - OPT_BYTES * 8) {1'b0}}, opt_bytes};
  assign opt_window = opt_reach[{1'b0, opt_ptr, 3'b000}+:56];

  genvar nop_index;
  generate
    for (nop_index = 0; nop_index < 3; nop_index = nop_index + 1) begin : g_nop
      wire [OPT_PTR_W:0] nop_at;
      assign nop_at = {1'b0, opt_ptr} + nop_index;
      assign opt_nop[nop_index] = (nop_at < {1'b0, opt_avail}) & (nop_at < {1'b0, opt_len}) &
          (opt_window[8*nop_index+:8] == 8'd1);
    end
  endgenerate

  assign opt_skip = ~opt_nop[0] ? 2'd0 : ~opt_nop[1] ? 2'd1 : ~opt_nop[2] ? 2'd2 : 2'd3;
  assign opt_at = opt_ptr + {{(OPT_PTR_W - 2) {1'b0}}, opt_skip};
  assign opt_head = opt_window[{1'b0, opt_skip, 3'b000}+:32];
  assign opt_kind = opt_head[7:0];
  assign opt_size = opt_head[15:8];
  assign step_value = {opt_head[23:16], opt_head[31:24]};
  assign opt_next = {3'b000, opt_at} + {1'b0, opt_size};
  assign opt_at_end = opt_at >= opt_len;
  assign opt_have_kind = opt_at < opt_avail;
  assign opt_have_size = ({1'b0, opt_at} + 7'd1) < {1'b0, opt_avail};
  assign opt_have_value = ({1'b0, opt_at} + 7'd3) < {1'b0, opt_avail};

  always @(*) begin
    step_done  = 1'b0;
    step_found = 1'b0;
    step_move  = opt_skip != 2'd0;
    step_ptr   = opt_at;
    if (opt_done || opt_avail == {OPT_PTR_W{1'b0}}) begin
      step_move = 1'b0;
    end else if (opt_at_end) begin
      step_done = 1'b1;
    end else if (!opt_have_kind) begin
      step_done = 1'b0;
    end else if (opt_kind == 8'd0) begin
      step_done = 1'b1;
    end else if (opt_kind == 8'd1) begin
      step_move = 1'b1;
      step_ptr  = opt_at + 1'b1;
    end else if (!opt_have_size) begin
      step_done = 1'b0;
    end else if (opt_size < 8'd2 || opt_next > {3'b000, opt_len}) begin
      step_done = 1'b1;
    end else if (opt_kind == 8'd2 && opt_size == 8'd4) begin
      step_done  = opt_have_value;
      step_found = opt_have_value;
    end else begin
      step_move = 1'b1;
      step_ptr  = opt_next[OPT_PTR_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opt_avail <= {OPT_PTR_W{1'b0}};
      opt_len   <= 6'd0;
      opt_ptr   <= {OPT_PTR_W{1'b0}};
      opt_done  <= 1'b0;
      mss_found <= 1'b0;
    end else if (opt_frame_start) begin
      opt_avail <= {OPT_PTR_W{1'b0}};
      opt_ptr   <= {OPT_PTR_W{1'b0}};
      opt_done  <= 1'b0;
      mss_found <= 1'b0;
    end else begin
      if (opt_len_load) begin
        opt_len <= opt_len_in;
      end
      if (opt_beat[0]) begin
        opt_avail <= 6'd2;
      end else if (opt_beat[1] | opt_beat[2] | opt_beat[3] | opt_beat[4] | opt_beat[5]) begin
        opt_avail <= opt_avail + 6'd8;
      end
      if (step_done) begin
        opt_done <= 1'b1;
      end
      if (step_found) begin
        mss_found <= 1'b1;
      end
      if (step_move) begin
        opt_ptr <= step_ptr;
      end
    end
  end

  always @(posedge clk) begin
    if (opt_beat[0]) begin
      opt_bytes[15:0] <= opt_data[63:48];
    end
    if (opt_beat[1]) begin
      opt_bytes[16+:64] <= opt_data;
    end
    if (opt_beat[2]) begin
      opt_bytes[80+:64] <= opt_data;
    end
    if (opt_beat[3]) begin
      opt_bytes[144+:64] <= opt_data;
    end
    if (opt_beat[4]) begin
      opt_bytes[208+:64] <= opt_data;
    end
    if (opt_beat[5]) begin
      opt_bytes[272+:64] <= opt_data;
    end
    if (step_found) begin
      mss_value <= step_value;
    end
  end

  // The walker's own find counts in the cycle it is made, so the fate cycle sees it.
  assign opt_mss_found = mss_found | step_found;
  assign opt_mss = mss_found ? mss_value : step_value;

endmodule
