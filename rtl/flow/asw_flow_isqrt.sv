// Integer square root rounded down, one result bit per pipeline stage
module asw_flow_isqrt #(
    parameter  int IN_W   = 46,
    parameter  int USER_W = 1,
    localparam int ROOT_W = (IN_W + 1) / 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [  IN_W-1:0] i_value,
    input  logic [USER_W-1:0] i_user,
    output logic              o_valid,
    output logic [ROOT_W-1:0] o_root,
    output logic [USER_W-1:0] o_user
);

  localparam int PADDED_W = 2 * ROOT_W;
  localparam int REM_W = ROOT_W + 2;

  typedef logic [PADDED_W-1:0] padded_t;
  typedef logic [ROOT_W-1:0] root_t;
  typedef logic [REM_W-1:0] rem_t;

  logic    [  ROOT_W:0] valid_r;
  padded_t              value_r [ROOT_W+1];
  root_t                root_r  [ROOT_W+1];
  rem_t                 rem_r   [ROOT_W+1];
  logic    [USER_W-1:0] user_r  [ROOT_W+1];

  // Stage 0 holds the operand
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ROOT_W-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    value_r[0] <= PADDED_W'(i_value);
    root_r[0]  <= '0;
    rem_r[0]   <= '0;
    user_r[0]  <= i_user;
  end

  // Each stage brings down two operand bits and decides one root bit
  for (genvar stage = 0; stage < ROOT_W; stage++) begin : g_stage
    rem_t           shifted;
    rem_t           trial;
    logic [REM_W:0] difference;

    assign shifted = {rem_r[stage][REM_W-3:0], value_r[stage][PADDED_W-1-:2]};
    assign trial = {root_r[stage], 2'b01};
    assign difference = {1'b0, shifted} - {1'b0, trial};

    always_ff @(posedge i_clk) begin
      value_r[stage+1] <= value_r[stage] << 2;
      user_r[stage+1]  <= user_r[stage];
      if (!difference[REM_W]) begin
        rem_r[stage+1]  <= difference[REM_W-1:0];
        root_r[stage+1] <= {root_r[stage][ROOT_W-2:0], 1'b1};
      end else begin
        rem_r[stage+1]  <= shifted;
        root_r[stage+1] <= {root_r[stage][ROOT_W-2:0], 1'b0};
      end
    end
  end

  assign o_valid = valid_r[ROOT_W] && i_rst_n;
  assign o_root  = root_r[ROOT_W];
  assign o_user  = user_r[ROOT_W];

endmodule
