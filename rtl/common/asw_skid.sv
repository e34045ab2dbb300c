// Skid buffer with registered ready and registered output
module asw_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data
);

  logic             in_ready_r;
  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             push;
  logic             output_free;
  logic             skid_valid_nxt;

  assign push        = i_in_valid && in_ready_r;
  assign output_free = !out_valid_r || i_out_ready;

  always_comb begin
    skid_valid_nxt = skid_valid_r;
    if (output_free) begin
      skid_valid_nxt = 1'b0;
    end else if (push) begin
      skid_valid_nxt = 1'b1;
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_ready_r   <= 1'b1;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      in_ready_r   <= !skid_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      if (output_free) begin
        out_valid_r <= skid_valid_r || push;
      end
    end
  end

  // Data
  always_ff @(posedge i_clk) begin
    if (output_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_in_data;
    end
    if (push && !output_free) begin
      skid_data_r <= i_in_data;
    end
  end

  // Outputs are gated so that they are low from the first cycle of reset
  assign o_in_ready  = in_ready_r && i_rst_n;
  assign o_out_valid = out_valid_r && i_rst_n;
  assign o_out_data  = out_data_r;

`ifndef SYNTHESIS
  // Checks
  a_no_push_into_full_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !skid_valid_r);

  a_skid_implies_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ));
`endif

endmodule
