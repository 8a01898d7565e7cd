// ============================================================================
// pen_state_pkg.sv : types of the state image unit
// ============================================================================

package pen_state_pkg;

  import pen_pkg::*;

  // verilog_format: off
  localparam int unsigned BITMAP_BEAT_W = $clog2(DATA_W);            // bit of a bitmap beat
  localparam int unsigned IMAGE_CMD_MAX = 4096;                       // beats of one read command
  localparam int unsigned GROUP_ENTRIES = ENTRIES_PER_BEAT;           // open variables a group
  localparam int unsigned GROUP_W       = $clog2(GROUP_ENTRIES + 1);
  localparam int unsigned HDR_BEAT_W    = $clog2(STATE_HDR_BEATS);
  localparam int unsigned BODY_W        = 16;                         // body beats field
  // verilog_format: on

  // Load sequence
  typedef enum logic [2:0] {
    LD_IDLE   = 3'd0,
    LD_HEAD   = 3'd1,  // header and generation word reads
    LD_CHECK  = 3'd2,  // registered compares of the header
    LD_DECIDE = 3'd3,  // compares combined
    LD_DATA   = 3'd4,  // bitmaps and body
    LD_HCRC   = 3'd5,  // header beats through the CRC
    LD_END    = 3'd6,  // CRC compare, parse stage empties
    LD_DRAIN  = 3'd7   // stopped, reads in flight return
  } ld_state_e;

  // Use of one image beat in the parse stage
  typedef enum logic [2:0] {
    BT_INVALID = 3'd0,
    BT_OPEN    = 3'd1,
    BT_FREE    = 3'd2,
    BT_ENTRY   = 3'd3,
    BT_VECTOR  = 3'd4
  } beat_kind_e;

  // Save sequence
  typedef enum logic [2:0] {
    SV_IDLE   = 3'd0,
    SV_WALK   = 3'd1,  // bitmaps and body
    SV_FLUSH  = 3'd2,  // last body bursts and their responses
    SV_HCRC   = 3'd3,  // header beats through the CRC
    SV_HEADER = 3'd4,  // header burst and its response
    SV_GEN    = 3'd5,  // generation word and its response
    SV_STOP   = 3'd6   // stopped, requests in flight complete
  } sv_state_e;

  // Walk of the variable state during a save
  typedef enum logic [1:0] {
    WK_INVALID = 2'd0,
    WK_OPEN    = 2'd1,
    WK_BODY    = 2'd2
  } walk_e;

  // Writes of a load to pen_peel and pen_inact
  typedef struct packed {
    logic [IDX_W-1:0] index;
    vstate_t          word;
  } vs_write_t;

  typedef struct packed {
    logic [IORD_W-1:0] ordinal;
    gf2_vec_t          vec;
  } vw_write_t;

  // Open variable on its way from the variable state to a body group
  typedef struct packed {
    logic [IDX_W-1:0]  index;
    logic              free_inactive;  // inactive and zero_vec
    logic [IORD_W-1:0] ordinal;        // vector address in pen_inact
    state_slot_t       slot;           // rec_index during a RESUME
  } open_var_t;

endpackage
