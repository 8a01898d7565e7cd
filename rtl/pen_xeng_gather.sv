// ============================================================================
// pen_xeng_gather.sv : write burst gather buffer and beat sender
// ============================================================================

module pen_xeng_gather
  import pen_pkg::*;
#(
    parameter int unsigned DEPTH = 2 * WR_BURST_MAX,
    parameter int unsigned CMDS  = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // room, reserved when a step is issued
    output logic o_beat_room,
    output logic o_cmd_room,
    input  logic i_reserve_beat,
    input  logic i_reserve_cmd,

    // beats in burst order
    input logic                 i_wr_valid,
    input logic    [DATA_W-1:0] i_wr_data,
    input logic                 i_wr_bad,
    input logic                 i_wr_first,
    input logic                 i_wr_last,
    input wr_req_t              i_wr_cmd,

    // write requester port
    output logic     o_wr_req_valid,
    output wr_req_t  o_wr_req,
    input  logic     i_wr_req_ready,
    output logic     o_wr_beat_valid,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_beat_ready,

    output logic o_idle,
    output logic o_send_idle,
    output logic o_ecc_ce,
    output logic o_ecc_ue
);

  localparam int unsigned GPTR_W = $clog2(DEPTH);
  localparam int unsigned CMD_W = $bits(wr_req_t) + 1;
  localparam int unsigned OUT_Q = 4;
  localparam int unsigned OUT_W = DATA_W + 2;
  localparam int unsigned ROOM_W = $clog2(DEPTH + 1);
  localparam int unsigned CROOM_W = $clog2(CMDS + 1);

  typedef struct packed {
    wr_req_t req;
    logic    bad;
  } gcmd_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              ue;
    logic              last;
  } out_beat_t;

  // ==========================================================================
  // Room
  // ==========================================================================

  logic [ ROOM_W-1:0] beat_room_r;
  logic [CROOM_W-1:0] cmd_room_r;
  logic               ram_re;
  logic               cmd_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_room_r <= ROOM_W'(DEPTH);
      cmd_room_r  <= CROOM_W'(CMDS);
    end else begin
      beat_room_r <= beat_room_r - ROOM_W'(i_reserve_beat) + ROOM_W'(ram_re);
      cmd_room_r  <= cmd_room_r - CROOM_W'(i_reserve_cmd) + CROOM_W'(cmd_pop);
    end
  end

  assign o_beat_room = beat_room_r != 0;
  assign o_cmd_room  = cmd_room_r != 0;

  // ==========================================================================
  // Gather RAM
  // ==========================================================================

  logic [GPTR_W-1:0] wr_ptr_r;
  logic [GPTR_W-1:0] rd_ptr_r;
  logic [DATA_W-1:0] ram_rdata;
  logic              ram_rvalid;
  logic              ram_ce;
  logic              ram_ue;

  pen_ecc_tp #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (i_wr_valid),
      .i_waddr (wr_ptr_r),
      .i_wdata (i_wr_data),
      .i_re    (ram_re),
      .i_raddr (rd_ptr_r),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_ce    (ram_ce),
      .o_ue    (ram_ue)
  );

  // ==========================================================================
  // Command assembly
  // ==========================================================================

  wr_req_t burst_cmd_r;
  logic    burst_bad_r;
  gcmd_t   cmd_in;
  gcmd_t   cmd_head;
  logic    cmd_empty;
  logic    cmd_full;
  logic    cmd_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r    <= '0;
      burst_bad_r <= 1'b0;
    end else if (i_wr_valid) begin
      wr_ptr_r    <= wr_ptr_r + 1'b1;
      burst_bad_r <= i_wr_last ? 1'b0 : (i_wr_first ? i_wr_bad : burst_bad_r || i_wr_bad);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid && i_wr_first) begin
      burst_cmd_r <= i_wr_cmd;
    end
  end

  assign cmd_push = i_wr_valid && i_wr_last;
  assign cmd_in = '{
          req: i_wr_first ? i_wr_cmd : burst_cmd_r,
          bad: i_wr_bad || (!i_wr_first && burst_bad_r)
      };

  /* verilator lint_off PINCONNECTEMPTY */
  pen_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMDS)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (cmd_push),
      .i_data (cmd_in),
      .i_pop  (cmd_pop),
      .o_valid(),
      .o_data (cmd_head),
      .o_empty(cmd_empty),
      .o_full (cmd_full),
      .o_free ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A burst holding a bad beat is never presented, and after an error of the
  // phase no new command is presented. Both wait here for the flush. A
  // command already presented stays valid until it is taken.
  logic presenting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      presenting_r <= 1'b0;
    end else begin
      presenting_r <= o_wr_req_valid && !i_wr_req_ready;
    end
  end

  assign o_wr_req_valid = !cmd_empty && !cmd_head.bad && (!i_stop || presenting_r);
  assign o_wr_req       = cmd_head.req;
  assign cmd_pop        = o_wr_req_valid && i_wr_req_ready;

  // ==========================================================================
  // Beat sender
  // ==========================================================================

  logic      [WBEATS_W-1:0] send_len_head;
  logic                     send_empty;
  logic                     send_full;
  logic                     send_pop;
  logic      [WBEATS_W-1:0] send_left_r;
  logic                     sending_r;
  logic      [         2:0] inflight_r;
  out_beat_t                out_in;
  out_beat_t                out_head;
  logic                     out_empty;
  logic                     out_full;
  logic      [         2:0] out_level_r;
  logic                     out_pop;
  logic                     pipe1_last_r;
  logic                     pipe2_last_r;
  logic                     zero_strb_r;

  /* verilator lint_off PINCONNECTEMPTY */
  pen_fifo #(
      .WIDTH(WBEATS_W),
      .DEPTH(CMDS)
  ) u_send_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (cmd_pop),
      .i_data (cmd_head.req.beats),
      .i_pop  (send_pop),
      .o_valid(),
      .o_data (send_len_head),
      .o_empty(send_empty),
      .o_full (send_full),
      .o_free ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reads are issued only with room for their data in the output FIFO
  assign send_pop = !sending_r && !send_empty;
  assign ram_re   = sending_r && (out_level_r + inflight_r < 3'(OUT_Q));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sending_r    <= 1'b0;
      send_left_r  <= '0;
      rd_ptr_r     <= '0;
      inflight_r   <= '0;
      pipe1_last_r <= 1'b0;
      pipe2_last_r <= 1'b0;
    end else begin
      if (send_pop) begin
        sending_r   <= 1'b1;
        send_left_r <= send_len_head;
      end else if (ram_re) begin
        send_left_r <= send_left_r - 1'b1;
        sending_r   <= send_left_r != 1;
      end
      if (ram_re) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      inflight_r   <= inflight_r + 3'(ram_re) - 3'(ram_rvalid);
      pipe1_last_r <= ram_re && send_left_r == 1;
      pipe2_last_r <= pipe1_last_r;
    end
  end

  assign out_in = '{data: ram_rdata, ue: ram_ue, last: pipe2_last_r};

  /* verilator lint_off PINCONNECTEMPTY */
  pen_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_Q)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (ram_rvalid),
      .i_data (out_in),
      .i_pop  (out_pop),
      .o_valid(),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_free ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_level_r <= '0;
    end else begin
      out_level_r <= out_level_r + 3'(ram_rvalid) - 3'(out_pop);
    end
  end

  // from an uncorrectable beat on, the burst completes with zero strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      zero_strb_r <= 1'b0;
    end else if (out_pop) begin
      zero_strb_r <= out_head.last ? 1'b0 : zero_strb_r || out_head.ue;
    end
  end

  assign o_wr_beat_valid = !out_empty;
  assign o_wr_beat = '{
          data: out_head.data,
          strb: (out_head.ue || zero_strb_r) ? '0 : '1,
          last: out_head.last
      };
  assign out_pop = o_wr_beat_valid && i_wr_beat_ready;

  assign o_send_idle = send_empty && !sending_r && inflight_r == 0 && out_empty;
  assign o_idle = cmd_empty && o_send_idle;
  assign o_ecc_ce = ram_rvalid && ram_ce;
  assign o_ecc_ue = ram_rvalid && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_write_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_reserve_beat |-> o_beat_room);

  a_cmd_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_reserve_cmd |-> o_cmd_room);

  a_cmd_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) cmd_push |-> !cmd_full);

  a_out_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) ram_rvalid |-> !out_full);

  a_send_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) cmd_pop |-> !send_full);

endmodule
