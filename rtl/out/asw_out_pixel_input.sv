// Pixel port input buffer of the strip writer and the stream path. An
// asw_skid takes the warp's beats, so the port's ready comes from a register
// and the unit behind it still takes a beat every cycle. We count the beats
// of each context inside, because a context stays pending until they leave.
module asw_out_pixel_input
  import asw_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_pixel_valid,
    output logic                      o_pixel_ready,
    input  pixel_beat_t               i_pixel,
    output logic                      o_pixel_valid,
    input  logic                      i_pixel_ready,
    output pixel_beat_t               o_pixel,
    output logic        [NUM_CTX-1:0] o_ctx_held
);

  localparam int COUNT_W = 2;

  typedef logic [COUNT_W-1:0] count_t;

  logic   port_accept;
  logic   unit_accept;
  count_t count_r     [NUM_CTX];

  asw_skid #(
      .WIDTH($bits(pixel_beat_t))
  ) u_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_pixel_valid),
      .o_in_ready (o_pixel_ready),
      .i_in_data  (i_pixel),
      .o_out_valid(o_pixel_valid),
      .i_out_ready(i_pixel_ready),
      .o_out_data (o_pixel)
  );

  assign port_accept = i_pixel_valid && o_pixel_ready;
  assign unit_accept = o_pixel_valid && i_pixel_ready;

  // Beats inside, per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) count_r[ctx] <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        count_r[ctx] <= count_r[ctx] + count_t'(port_accept && i_pixel.ctx == CTX_W'(ctx))
            - count_t'(unit_accept && o_pixel.ctx == CTX_W'(ctx));
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) o_ctx_held[ctx] = count_r[ctx] != '0;
  end

`ifndef SYNTHESIS
  int beats_inside;

  always_comb begin
    beats_inside = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) beats_inside += 32'(count_r[ctx]);
  end

  // Pixel port
  a_pixel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pixel_valid && !o_pixel_ready |=> i_pixel_valid && i_pixel == $past(
      i_pixel
  ));

  // Counts against the buffer
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_inside <= 2);

  a_count_covers_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pixel_valid |-> count_r[o_pixel.ctx] != '0);

  a_empty_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pixel_valid |-> beats_inside == 0);
`endif

endmodule
