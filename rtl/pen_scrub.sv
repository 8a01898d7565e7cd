// ============================================================================
// pen_scrub.sv : background scrubber of the profile RAMs
// ============================================================================

module pen_scrub
  import pen_pkg::*;
#(
    parameter int unsigned INTERVAL_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       [INTERVAL_W-1:0] i_interval,
    input prof_info_t [  PROFILES-1:0] i_prof,

    // one access at a time, on the lowest priority of each RAM
    output logic              o_ptr_req,
    output logic              o_col_req,
    output logic              o_row_req,
    output logic              o_we,
    output logic [EDGE_W-1:0] o_addr,
    output logic [EOFS_W-1:0] o_wdata,
    input  logic              i_ptr_gnt,
    input  logic              i_col_gnt,
    input  logic              i_row_gnt,

    // read returns of the scrubber's own reads
    input logic              i_ptr_rvalid,
    input logic [EOFS_W-1:0] i_ptr_rdata,
    input logic              i_ptr_ce,
    input logic              i_ptr_ue,
    input logic              i_col_rvalid,
    input logic [EDGE_W-1:0] i_col_rdata,
    input logic              i_col_ce,
    input logic              i_col_ue,
    input logic              i_row_rvalid,
    input logic [EDGE_W-1:0] i_row_rdata,
    input logic              i_row_ce,
    input logic              i_row_ue,

    // loader writes, which make a pending write-back stale
    input logic              i_load_ptr_write,
    input logic [ PTR_W-1:0] i_load_ptr_addr,
    input logic              i_load_col_write,
    input logic              i_load_row_write,
    input logic [EDGE_W-1:0] i_load_edge_addr,

    // uncorrectable word in a valid slot
    output logic              o_lost_valid,
    output logic [PROF_W-1:0] o_lost_slot
);

  typedef enum logic [1:0] {
    POOL_COL,
    POOL_ROW,
    POOL_PTR
  } pool_e;

  typedef enum logic [1:0] {
    SC_WALK,
    SC_RESULT,
    SC_WRITE
  } state_e;

  // ==========================================================================
  // Pace
  // ==========================================================================

  // The count runs from one, a step ahead of the cycles since the last read,
  // so the interval is compared as it is, without a decrement in front of
  // the compare. Its top bit is set only at 2**INTERVAL_W, where the low bits
  // are zero, so dropping that bit before the increment wraps it to one.
  logic [INTERVAL_W:0] tick_r;
  logic                due;
  logic                read_gnt;

  assign due = (i_interval != '0) && (tick_r >= (INTERVAL_W + 1)'(i_interval));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || read_gnt) begin
      tick_r <= (INTERVAL_W + 1)'(1);
    end else if (!due) begin
      tick_r <= (INTERVAL_W + 1)'(tick_r[INTERVAL_W-1:0]) + 1'b1;
    end
  end

  // ==========================================================================
  // Cursor over the slots and their pools
  // ==========================================================================

  state_e                  state_r;
  logic       [PROF_W-1:0] slot_r;
  pool_e                   pool_r;
  logic       [EOFS_W-1:0] offset_r;
  // The scrubber reads the shape of a slot, not its identity
  /* verilator lint_off UNUSEDSIGNAL */
  prof_info_t              info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    binary;
  logic       [EOFS_W-1:0] pool_size;
  logic                    eligible;
  logic       [EDGE_W-1:0] cursor_addr;
  logic                    step;

  assign info   = i_prof[slot_r];
  assign binary = (info.kind == KIND_BINARY);

  // The pool sizes do not depend on k
  logic unused;
  assign unused = ^info.k;

  // RS tables use only the column pool
  always_comb begin
    unique case (pool_r)
      POOL_COL: pool_size = info.edges;
      POOL_ROW: pool_size = binary ? info.edges : '0;
      default:  pool_size = binary ? EOFS_W'(info.n) + EOFS_W'(info.m) + EOFS_W'(2) : '0;
    endcase
  end

  // A slot being loaded is invalid, so words the loader has not written are never read
  assign eligible = info.valid && (offset_r < pool_size);
  assign cursor_addr = (pool_r == POOL_PTR) ? EDGE_W'(info.ptr_base) + EDGE_W'(offset_r) :
      info.edge_base + EDGE_W'(offset_r);

  assign step = (state_r == SC_WALK) && due && (!eligible || read_gnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r   <= '0;
      pool_r   <= POOL_COL;
      offset_r <= '0;
    end else if (step) begin
      if (eligible && ((offset_r + EOFS_W'(1)) < pool_size)) begin
        offset_r <= offset_r + EOFS_W'(1);
      end else begin
        offset_r <= '0;
        unique case (pool_r)
          POOL_COL: pool_r <= POOL_ROW;
          POOL_ROW: pool_r <= POOL_PTR;
          default: begin
            pool_r <= POOL_COL;
            slot_r <= slot_r + PROF_W'(1);
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Read, check and write back
  // ==========================================================================

  logic  [PROF_W-1:0] op_slot_r;
  pool_e              op_pool_r;
  logic  [EDGE_W-1:0] op_addr_r;
  logic  [EOFS_W-1:0] op_data_r;
  logic               op_stale_r;
  logic               read_req;
  logic               write_req;
  logic               gnt;
  logic               rvalid;
  logic  [EOFS_W-1:0] rdata;
  logic               ce;
  logic               ue;
  logic               load_hit;
  logic               write_drop;

  assign read_req  = (state_r == SC_WALK) && due && eligible;
  assign write_req = (state_r == SC_WRITE) && !write_drop;

  always_comb begin
    o_ptr_req = 1'b0;
    o_col_req = 1'b0;
    o_row_req = 1'b0;
    if (read_req) begin
      o_ptr_req = (pool_r == POOL_PTR);
      o_col_req = (pool_r == POOL_COL);
      o_row_req = (pool_r == POOL_ROW);
    end else if (write_req) begin
      o_ptr_req = (op_pool_r == POOL_PTR);
      o_col_req = (op_pool_r == POOL_COL);
      o_row_req = (op_pool_r == POOL_ROW);
    end
  end

  assign o_we = (state_r == SC_WRITE);
  assign o_addr = (state_r == SC_WRITE) ? op_addr_r : cursor_addr;
  assign o_wdata = op_data_r;

  assign gnt = (o_ptr_req && i_ptr_gnt) || (o_col_req && i_col_gnt) || (o_row_req && i_row_gnt);
  assign read_gnt = read_req && gnt;

  always_comb begin
    unique case (op_pool_r)
      POOL_COL: begin
        rvalid = i_col_rvalid;
        rdata  = EOFS_W'(i_col_rdata);
        ce     = i_col_ce;
        ue     = i_col_ue;
      end
      POOL_ROW: begin
        rvalid = i_row_rvalid;
        rdata  = EOFS_W'(i_row_rdata);
        ce     = i_row_ce;
        ue     = i_row_ue;
      end
      default: begin
        rvalid = i_ptr_rvalid;
        rdata  = i_ptr_rdata;
        ce     = i_ptr_ce;
        ue     = i_ptr_ue;
      end
    endcase
  end

  // A loader write to the word, or a slot that is no longer valid, makes the
  // read value stale, and then nothing is written back or invalidated
  always_comb begin
    unique case (op_pool_r)
      POOL_COL: load_hit = i_load_col_write && (i_load_edge_addr == op_addr_r);
      POOL_ROW: load_hit = i_load_row_write && (i_load_edge_addr == op_addr_r);
      default:  load_hit = i_load_ptr_write && (EDGE_W'(i_load_ptr_addr) == op_addr_r);
    endcase
  end

  assign write_drop = op_stale_r || load_hit || !i_prof[op_slot_r].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= SC_WALK;
      op_stale_r <= 1'b0;
    end else begin
      unique case (state_r)
        SC_WALK: begin
          if (read_gnt) begin
            op_stale_r <= 1'b0;
            state_r    <= SC_RESULT;
          end
        end
        SC_RESULT: begin
          if (load_hit) begin
            op_stale_r <= 1'b1;
          end
          if (rvalid) begin
            state_r <= (ce && !ue) ? SC_WRITE : SC_WALK;
          end
        end
        default: begin
          if (write_drop || gnt) begin
            state_r <= SC_WALK;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_gnt) begin
      op_slot_r <= slot_r;
      op_pool_r <= pool_r;
      op_addr_r <= cursor_addr;
    end
    if ((state_r == SC_RESULT) && rvalid) begin
      op_data_r <= rdata;
    end
  end

  assign o_lost_valid = (state_r == SC_RESULT) && rvalid && ue && !op_stale_r && !load_hit &&
      i_prof[op_slot_r].valid;
  assign o_lost_slot = op_slot_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_ptr_req, o_col_req, o_row_req}
  ));

  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ptr_rvalid || i_col_rvalid || i_row_rvalid) |-> state_r == SC_RESULT);

  a_return_in_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_gnt |-> ##2 rvalid);

  a_read_valid_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_gnt |-> info.valid);

  a_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_gnt |=> !read_gnt);

  // The count from one against a count of the cycles since the last read
  logic [INTERVAL_W-1:0] cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || read_gnt) begin
      cycles_r <= '0;
    end else if (!due) begin
      cycles_r <= cycles_r + 1'b1;
    end
  end

  a_tick_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tick_r == (INTERVAL_W + 1)'(cycles_r) + 1'b1) &&
      (due == ((i_interval != '0) && (cycles_r >= i_interval - 1'b1))));
  // verilator coverage_on
`endif

endmodule
