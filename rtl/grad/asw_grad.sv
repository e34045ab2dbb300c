// Gradient unit of the flow path. The front turns row commands into line
// buffer loads and block commands into block records, the J tag stage runs
// ahead of the data and requests missing tile pairs, a deep block FIFO covers
// the read latency, and the data stage gathers each window for the sum
// pipeline. Results of a stopped context are dropped at the output.
module asw_grad
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::*;
  import asw_grad_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_cmd_valid,
    output logic                       o_cmd_ready,
    input  grad_cmd_t                  i_cmd,
    output logic                       o_result_valid,
    input  logic                       i_result_ready,
    output grad_result_t               o_result,
    input  logic         [NUM_CTX-1:0] i_stop,
    output logic                       o_idle,
    output logic                       o_irow_rd_req_valid,
    input  logic                       i_irow_rd_req_ready,
    output mem_req_t                   o_irow_rd_req,
    input  logic                       i_irow_rd_cpl_valid,
    input  rd_cpl_t                    i_irow_rd_cpl,
    output logic                       o_jtile_rd_req_valid,
    input  logic                       i_jtile_rd_req_ready,
    output mem_req_t                   o_jtile_rd_req,
    input  logic                       i_jtile_rd_cpl_valid,
    input  rd_cpl_t                    i_jtile_rd_cpl
);

  localparam int CMD_FIFO_DEPTH = 4;
  localparam int BLOCK_FIFO_DEPTH = 64;

  // Command FIFO
  logic                                     cmd_valid;
  logic                                     cmd_pop;
  grad_cmd_t                                cmd;
  logic      [$clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_count;

  asw_fifo #(
      .WIDTH($bits(grad_cmd_t)),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_cmd_valid),
      .o_in_ready (o_cmd_ready),
      .i_in_data  (i_cmd),
      .o_out_valid(cmd_valid),
      .i_out_ready(cmd_pop),
      .o_out_data (cmd),
      .o_count    (cmd_count)
  );

  // Front
  logic             flush;
  logic             load_valid;
  logic             load_ready;
  tile_row_t        load_tile_row;
  ctx_t             load_ctx;
  addr_t            load_base;
  logic       [7:0] load_pitch_high;
  level_dim_t       load_width;
  logic             use_valid;
  slot_t            use_slot_low;
  slot_t            use_slot_high;
  logic             entry_valid;
  logic             entry_ready;
  j_entry_t         entry;
  logic             front_busy;

  asw_grad_front u_front (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_pop        (cmd_pop),
      .i_cmd            (cmd),
      .i_stop           (i_stop),
      .o_flush          (flush),
      .o_load_valid     (load_valid),
      .i_load_ready     (load_ready),
      .o_load_tile_row  (load_tile_row),
      .o_load_ctx       (load_ctx),
      .o_load_base      (load_base),
      .o_load_pitch_high(load_pitch_high),
      .o_load_width     (load_width),
      .o_use_valid      (use_valid),
      .o_use_slot_low   (use_slot_low),
      .o_use_slot_high  (use_slot_high),
      .o_entry_valid    (entry_valid),
      .i_entry_ready    (entry_ready),
      .o_entry          (entry),
      .o_busy           (front_busy)
  );

  // I line buffer loader
  logic                 irelease_valid;
  slot_t                irelease_slot_low;
  slot_t                irelease_slot_high;
  logic  [ I_SLOTS-1:0] slot_loading;
  logic                 ifill_valid;
  logic                 ifill_bank;
  logic  [I_WORD_W-1:0] ifill_word;
  beat_t                ifill_data;
  logic                 iload_busy;

  asw_grad_iload u_iload (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .i_stop             (i_stop),
      .i_load_valid       (load_valid),
      .o_load_ready       (load_ready),
      .i_load_tile_row    (load_tile_row),
      .i_load_ctx         (load_ctx),
      .i_load_base        (load_base),
      .i_load_pitch_high  (load_pitch_high),
      .i_load_width       (load_width),
      .i_use_valid        (use_valid),
      .i_use_slot_low     (use_slot_low),
      .i_use_slot_high    (use_slot_high),
      .i_release_valid    (irelease_valid),
      .i_release_slot_low (irelease_slot_low),
      .i_release_slot_high(irelease_slot_high),
      .o_slot_loading     (slot_loading),
      .o_rd_req_valid     (o_irow_rd_req_valid),
      .i_rd_req_ready     (i_irow_rd_req_ready),
      .o_rd_req           (o_irow_rd_req),
      .i_rd_cpl_valid     (i_irow_rd_cpl_valid),
      .i_rd_cpl           (i_irow_rd_cpl),
      .o_fill_valid       (ifill_valid),
      .o_fill_bank        (ifill_bank),
      .o_fill_word        (ifill_word),
      .o_fill_data        (ifill_data),
      .o_busy             (iload_busy)
  );

  // J tag stage
  logic                       looked_valid;
  logic                       looked_ready;
  block_t                     looked_up;
  logic                       jrelease_valid;
  logic   [         1:0][1:0] jrelease_need;
  line_t  [         1:0][1:0] jrelease_lines;
  logic   [ J_LINES-1:0]      line_busy;
  logic                       jfill_valid;
  logic                       jfill_bank;
  logic   [J_WORD_W-1:0]      jfill_word;
  beat_t                      jfill_data;
  logic                       jtag_busy;

  asw_grad_jtag u_jtag (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_entry_valid  (entry_valid),
      .o_entry_ready  (entry_ready),
      .i_entry        (entry),
      .o_block_valid  (looked_valid),
      .i_block_ready  (looked_ready),
      .o_block        (looked_up),
      .i_release_valid(jrelease_valid),
      .i_release_need (jrelease_need),
      .i_release_lines(jrelease_lines),
      .o_line_busy    (line_busy),
      .o_fill_valid   (jfill_valid),
      .o_fill_bank    (jfill_bank),
      .o_fill_word    (jfill_word),
      .o_fill_data    (jfill_data),
      .o_rd_req_valid (o_jtile_rd_req_valid),
      .i_rd_req_ready (i_jtile_rd_req_ready),
      .o_rd_req       (o_jtile_rd_req),
      .i_rd_cpl_valid (i_jtile_rd_cpl_valid),
      .i_rd_cpl       (i_jtile_rd_cpl),
      .o_busy         (jtag_busy)
  );

  // Register between the tag compare and the block FIFO's RAM
  logic   tagged_valid;
  logic   tagged_ready;
  block_t tagged_block;

  asw_skid #(
      .WIDTH($bits(block_t))
  ) u_block_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (looked_valid),
      .o_in_ready (looked_ready),
      .i_in_data  (looked_up),
      .o_out_valid(tagged_valid),
      .i_out_ready(tagged_ready),
      .o_out_data (tagged_block)
  );

  // Block FIFO over the read latency
  logic                                    block_valid;
  logic                                    block_pop;
  block_t                                  block;
  logic   [$clog2(BLOCK_FIFO_DEPTH+1)-1:0] block_count;

  asw_fifo_ram #(
      .WIDTH($bits(block_t)),
      .DEPTH(BLOCK_FIFO_DEPTH)
  ) u_block_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (tagged_valid),
      .o_in_ready (tagged_ready),
      .i_in_data  (tagged_block),
      .o_out_valid(block_valid),
      .i_out_ready(block_pop),
      .o_out_data (block),
      .o_count    (block_count)
  );

  // Data stage
  logic    window_valid;
  logic    window_ready;
  pixel_window_t window;
  logic    gather_busy;

  asw_grad_gather u_gather (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_block_valid       (block_valid),
      .o_block_pop         (block_pop),
      .i_block             (block),
      .i_line_busy         (line_busy),
      .i_slot_loading      (slot_loading),
      .i_ifill_valid       (ifill_valid),
      .i_ifill_bank        (ifill_bank),
      .i_ifill_word        (ifill_word),
      .i_ifill_data        (ifill_data),
      .i_jfill_valid       (jfill_valid),
      .i_jfill_bank        (jfill_bank),
      .i_jfill_word        (jfill_word),
      .i_jfill_data        (jfill_data),
      .o_window_valid      (window_valid),
      .i_window_ready      (window_ready),
      .o_window            (window),
      .o_jrelease_valid    (jrelease_valid),
      .o_jrelease_need     (jrelease_need),
      .o_jrelease_lines    (jrelease_lines),
      .o_irelease_valid    (irelease_valid),
      .o_irelease_slot_low (irelease_slot_low),
      .o_irelease_slot_high(irelease_slot_high),
      .o_busy              (gather_busy)
  );

  // Sums
  logic          sums_valid;
  logic          sums_ready;
  result_entry_t sums_result;
  logic          sums_busy;

  asw_grad_sums u_sums (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_window_valid(window_valid),
      .o_window_ready(window_ready),
      .i_window      (window),
      .o_result_valid(sums_valid),
      .i_result_ready(sums_ready),
      .o_result      (sums_result),
      .o_busy        (sums_busy)
  );

  // Results of a stopped context leave without a handshake, at the FIFO head or in the output
  // register. The output register keeps its context one-hot, so the stop reaches the port's valid
  // through a single AND-OR.
  logic                       out_valid_r;
  grad_result_t               out_result_r;
  logic         [NUM_CTX-1:0] out_ctx_one_hot_r;
  logic                       out_drop;
  logic                       out_free;
  logic                       head_drop;

  assign head_drop  = sums_valid && i_stop[sums_result.ctx];
  assign out_drop   = out_valid_r && |(out_ctx_one_hot_r & i_stop);
  assign out_free   = !out_valid_r || i_result_ready || out_drop;
  assign sums_ready = head_drop || out_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= sums_valid && !head_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && sums_valid && !head_drop) begin
      out_result_r <= sums_result.result;
      out_ctx_one_hot_r <= NUM_CTX'(1) << sums_result.ctx;
    end
  end

  assign o_result_valid = out_valid_r && !out_drop && i_rst_n;
  assign o_result = out_result_r;

  // Idle is registered, and a command taken in the cycle before clears it, because the
  // registered state has not seen that command yet
  logic idle_r;
  logic cmd_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r      <= 1'b0;
      cmd_taken_r <= 1'b0;
    end else begin
      idle_r <= !cmd_valid && cmd_count == '0 && !front_busy && !iload_busy && !jtag_busy &&
          !tagged_valid && !block_valid && block_count == '0 && !gather_busy && !sums_busy &&
          !out_valid_r;
      cmd_taken_r <= i_cmd_valid && o_cmd_ready;
    end
  end

  assign o_idle = idle_r && !cmd_taken_r;

`ifndef SYNTHESIS
  // Checks
  a_outputs_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cmd_ready && !o_result_valid &&
      !o_irow_rd_req_valid && !o_jtile_rd_req_valid);

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready && !out_drop |=>
      out_valid_r && $stable(
      o_result
  ));

  a_irow_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irow_rd_req_valid && !i_irow_rd_req_ready |=> o_irow_rd_req_valid && $stable(
      o_irow_rd_req
  ));

  a_jtile_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_jtile_rd_req_valid && !i_jtile_rd_req_ready |=>
      o_jtile_rd_req_valid && $stable(
      o_jtile_rd_req
  ));
`endif

endmodule
