// Flow path widths and the command and result types between solver and gradient unit
package asw_flow_pkg;

  import asw_pkg::*;

  localparam int FLOW_LEVELS = 4;
  localparam int LEVEL_DIM_W = 11;
  localparam int LEVEL_PITCH_W = 16;
  localparam int BLOCK_INDEX_W = 9;
  localparam int FLOW_VEC_W = 12;
  localparam int LUMA_W = 8;
  localparam int GRAD_USER_W = 16;

  // Structure tensor and mismatch sums over a 5x5 window
  localparam int G_DIAG_W = 21;
  localparam int G_CROSS_W = 22;
  localparam int B_SUM_W = 24;

  typedef logic signed [FLOW_VEC_W-1:0] flow_vec_t;
  typedef logic [LEVEL_DIM_W-1:0] level_dim_t;
  typedef logic [BLOCK_INDEX_W-1:0] block_index_t;

  // One command to the gradient unit: a block row set-up or a block iteration
  typedef struct packed {
    logic                     row;
    logic                     invalidate;
    ctx_t                     ctx;
    addr_t                    i_base;
    addr_t                    j_base;
    logic [LEVEL_PITCH_W-1:0] pitch;
    level_dim_t               width;
    level_dim_t               height;
    block_index_t             block_row;
    block_index_t             block_col;
    flow_vec_t                vx;
    flow_vec_t                vy;
    logic [GRAD_USER_W-1:0]   user;
  } grad_cmd_t;

  typedef struct packed {
    logic [G_DIAG_W-1:0]         gxx;
    logic signed [G_CROSS_W-1:0] gxy;
    logic [G_DIAG_W-1:0]         gyy;
    logic signed [B_SUM_W-1:0]   bx;
    logic signed [B_SUM_W-1:0]   by;
    logic [GRAD_USER_W-1:0]      user;
  } grad_result_t;

endpackage
