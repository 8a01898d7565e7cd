// ============================================================================
// pen_jobq_pkg.sv : job queue types
// ============================================================================

package pen_jobq_pkg;

  import pen_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned CTX_W      = $clog2(CONTEXTS);
  localparam int unsigned CTX_CNT_W  = CTX_W + 1;
  localparam int unsigned DESC_BEATS = 4;
  localparam int unsigned BEAT_W     = $clog2(DESC_BEATS);
  localparam int unsigned CYCLE_W    = 32;
  localparam int unsigned CYCLE_HALF = CYCLE_W / 2;
  localparam int unsigned DESC_LOG2  = 6;      // 64-byte descriptors
  localparam int unsigned REC_LOG2   = 5;      // 32-byte records
  localparam int unsigned SIZE_MAX   = 65536;  // largest segment size T
  // verilog_format: on

  // ==========================================================================
  // Contexts
  // ==========================================================================

  typedef enum logic [2:0] {
    CTX_FREE   = 3'd0,
    CTX_FETCH  = 3'd1,  // reserved, descriptor read in flight
    CTX_QUEUED = 3'd2,
    CTX_RUN    = 3'd3,
    CTX_DONE   = 3'd4   // outcome known, record not yet written
  } ctx_state_e;

  // Parsed descriptor
  typedef struct packed {
    logic [7:0]          opcode;
    logic [PROF_W-1:0]   profile;
    logic [TAG_W-1:0]    tag;
    job_flags_t          flags;
    logic [3:0]          retry_limit;
    logic [SIZE_W-1:0]   seg_size;
    logic [STRIDE_W-1:0] stride;
    logic [ADDR_W-1:0]   block_base;     // image address of LOAD_PROFILE
    logic [ADDR_W-1:0]   erasure_addr;
    logic [ADDR_W-1:0]   unrec_addr;
    logic [ADDR_W-1:0]   scratch_base;
    logic [15:0]         scratch_slots;
    logic [EDGE_W-1:0]   edge_base;
    logic [PTR_W-1:0]    ptr_base;
    logic [SEQ_W-1:0]    target;         // ABORT
    logic [ADDR_W-1:0]   state_in;       // RESUME
    logic [ADDR_W-1:0]   state_out;      // KEEP
  } desc_t;

  // Record fields of a coding job
  typedef struct packed {
    logic               cap_erasures;
    logic               cap_inact;
    logic [7:0]         attempts;
    logic [15:0]        recovered;
    logic [15:0]        restored;
    logic [15:0]        unrecovered;
    logic [15:0]        crc_failures;
    logic [INACT_W-1:0] inactivations;
    logic [INACT_W-1:0] rank;
    logic [LOC_W-1:0]   located;
    logic [IDX_W-1:0]   last_located;
    logic [CNT_W-1:0]   residual;
    logic [INACT_W-1:0] new_pivots;        // RESUME from an ELIM image
    logic [CNT_W-1:0]   arrivals_used;     // RESUME
    logic [CNT_W-1:0]   newly_determined;  // RESUME
    logic               kept;              // image and generation word written
  } cres_t;

  // One completion record
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [TAG_W-1:0]   tag;
    logic [7:0]         opcode;
    outcome_e           outcome;
    logic               irq;
    cres_t              res;
    logic [CYCLE_W-1:0] cycles;
  } cpl_rec_t;

  // ==========================================================================
  // Controller states
  // ==========================================================================

  typedef enum logic [3:0] {
    EX_IDLE         = 4'd0,
    EX_PEEL         = 4'd1,
    EX_CHECK        = 4'd2,
    EX_DATA         = 4'd3,
    EX_COMMIT       = 4'd4,
    EX_BITMAP       = 4'd5,
    EX_MARK         = 4'd6,
    EX_GFINV        = 4'd7,
    EX_BITMAP_CHECK = 4'd8,
    EX_LOCATE       = 4'd9,
    EX_CLEAR        = 4'd10,  // generation word cleared before the first structure phase
    EX_LOAD         = 4'd11,  // state-in loaded before a structure phase
    EX_SAVE         = 4'd12   // state image written after the bitmap phase
  } exec_state_e;

  typedef enum logic [2:0] {
    CP_IDLE  = 3'd0,
    CP_BEAT0 = 3'd1,
    CP_RSP0  = 3'd2,
    CP_BEAT1 = 3'd3,
    CP_RSP1  = 3'd4
  } cpl_state_e;

  typedef enum logic [1:0] {
    LD_IDLE = 2'd0,
    LD_REQ  = 2'd1,
    LD_WAIT = 2'd2
  } load_state_e;

  // ==========================================================================
  // Functions
  // ==========================================================================

  // Index mask of a ring of 2**log2 entries
  function automatic logic [RING_W-1:0] ring_mask(input logic [3:0] log2);
    logic [RING_W-1:0] mask;
    for (int bit_index = 0; bit_index < RING_W; bit_index++) begin
      mask[bit_index] = (bit_index < int'(log2));
    end
    return mask;
  endfunction

endpackage
