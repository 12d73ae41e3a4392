// =============================================================================
// dtq_cand_pkg.sv : candidate generator block configuration
// =============================================================================

package dtq_cand_pkg;

  localparam int unsigned RaW = 19;
  localparam int unsigned ScaleW = 7;
  localparam int unsigned ListShiftW = 4;

  // Quantizer of a block
  typedef enum logic [1:0] {
    ModeDz     = 2'd0,
    ModeScalar = 2'd1,
    ModeDq     = 2'd2
  } cand_mode_e;

  // Block constants, held per slot and parity and carried with each coefficient
  typedef struct packed {
    cand_mode_e          mode;
    logic                flat;
    dtq_pkg::dtq_joint_e joint;
    logic [RaW-1:0]      recip_a;
    logic [ScaleW-1:0]   scale_a;
    logic [4:0]          exact_shift;
    logic signed [6:0]   v_shift;
    logic [8:0]          dz_offset;
    logic [15:0]         il_mant;
    logic signed [9:0]   zero_shift;
    logic [15:0]         ds_mant;
    logic signed [9:0]   dist_shift;
  } cand_cfg_t;

  // Resampling of a block's scaling list
  typedef struct packed {
    logic                  flat;
    logic                  dc;
    logic [ListShiftW-1:0] shift_x;
    logic [ListShiftW-1:0] shift_y;
  } cand_list_cfg_t;

endpackage
