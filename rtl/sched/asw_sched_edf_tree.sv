// Pipelined earliest-deadline tree over the contexts of one unit
module asw_sched_edf_tree
  import asw_pkg::*;
  import asw_sched_pkg::*;
#(
    parameter  int N      = 8,
    localparam int LEVELS = $clog2(N)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  edf_entry_t [N-1:0] i_entries,
    output logic               o_valid,
    output ctx_t               o_ctx
);

  // Node outputs, level 0 being the registered inputs
  edf_entry_t level[LEVELS+1][N];
  edf_entry_t [N-1:0] entries_r;
  logic [N-1:0] entries_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_valid_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        entries_valid_r[i] <= i_entries[i].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    entries_r <= i_entries;
  end

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign level[0][i] = '{
            valid: entries_valid_r[i],
            holder: entries_r[i].holder,
            ctx: entries_r[i].ctx,
            deadline: entries_r[i].deadline
        };
  end

  // Lower context numbers sit on the left, so a tie without the holder keeps
  // the lower number
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    for (genvar n = 0; n < (N >> (l + 1)); n++) begin : g_node
      asw_sched_edf_node u_node (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_left  (level[l][2*n]),
          .i_right (level[l][2*n+1]),
          .o_winner(level[l+1][n])
      );
    end
    for (genvar n = (N >> (l + 1)); n < N; n++) begin : g_unused
      assign level[l+1][n] = '0;
    end
  end

  assign o_valid = level[LEVELS][0].valid;
  assign o_ctx   = level[LEVELS][0].ctx;

endmodule
