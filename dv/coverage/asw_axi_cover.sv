// Cover points of the AXI engine, taken at its ports
module asw_axi_cover
  import asw_pkg::*;
  import asw_axi_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input ctx_cfg_t [ NUM_CTX-1:0]     i_ctx_cfg,
    input logic     [ NUM_CTX-1:0]     i_stop,
    input logic                        i_fault_valid,
    input fault_t                      i_fault,
    input logic                        i_arvalid,
    input logic                        i_arready,
    input logic     [AXI_ID_W-1:0]     i_arid,
    input logic                        i_rvalid,
    input logic                        i_rready,
    input logic     [AXI_ID_W-1:0]     i_rid,
    input logic     [         1:0]     i_rresp,
    input logic                        i_rlast,
    input logic                        i_awvalid,
    input logic                        i_awready,
    input logic     [AXI_ID_W-1:0]     i_awid,
    input logic                        i_bvalid,
    input logic                        i_bready,
    input logic     [AXI_ID_W-1:0]     i_bid,
    input logic     [         1:0]     i_bresp,
    input logic                        i_cmd_rd_cpl_valid,
    input rd_cpl_t                     i_cmd_rd_cpl,
    input logic                        i_depth_cpl_valid,
    input rd_cpl_t                     i_depth_cpl
);

  localparam int BLOCK_W = ADDR_W - 8;

  typedef logic [6:0] count_t;

  // Bursts in flight per context, from address handshake to last beat or B
  count_t [NUM_CTX-1:0] reads_r;
  count_t [NUM_CTX-1:0] writes_r;
  count_t               reads_total;
  count_t               writes_total;
  logic                 read_start;
  logic                 read_end;
  logic                 write_start;
  logic                 write_end;
  ctx_t                 read_start_ctx;
  ctx_t                 read_end_ctx;
  ctx_t                 write_start_ctx;
  ctx_t                 write_end_ctx;

  assign read_start = i_arvalid && i_arready;
  assign read_end = i_rvalid && i_rready && i_rlast;
  assign write_start = i_awvalid && i_awready;
  assign write_end = i_bvalid && i_bready;
  assign read_start_ctx = i_arid[AXI_ID_W-1-:CTX_W];
  assign read_end_ctx = i_rid[AXI_ID_W-1-:CTX_W];
  assign write_start_ctx = i_awid[AXI_ID_W-1-:CTX_W];
  assign write_end_ctx = i_bid[AXI_ID_W-1-:CTX_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      writes_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        reads_r[c] <= reads_r[c] + count_t'(read_start && read_start_ctx == CTX_W'(c))
            - count_t'(read_end && read_end_ctx == CTX_W'(c));
        writes_r[c] <= writes_r[c] + count_t'(write_start && write_start_ctx == CTX_W'(c))
            - count_t'(write_end && write_end_ctx == CTX_W'(c));
      end
    end
  end

  always_comb begin
    reads_total  = '0;
    writes_total = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      reads_total  = reads_total + reads_r[c];
      writes_total = writes_total + writes_r[c];
    end
  end

  // A context at its own quota while the engine is at its global limit
  logic read_quota_full;
  logic write_quota_full;

  always_comb begin
    read_quota_full  = 1'b0;
    write_quota_full = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_ctx_cfg[c].read_quota != '0 && reads_r[c] == count_t'(i_ctx_cfg[c].read_quota)) begin
        read_quota_full = 1'b1;
      end
      if (i_ctx_cfg[c].write_quota != '0
          && writes_r[c] == count_t'(i_ctx_cfg[c].write_quota)) begin
        write_quota_full = 1'b1;
      end
    end
  end

  // A stop raised for a context with reads in flight
  logic [NUM_CTX-1:0] stop_r;
  logic               stop_with_reads;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= '0;
    end else begin
      stop_r <= i_stop;
    end
  end

  always_comb begin
    stop_with_reads = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_stop[c] && !stop_r[c] && reads_r[c] != '0) stop_with_reads = 1'b1;
    end
  end

  // Window fault next to or inside window w of the faulting context
  logic [NUM_WINDOWS-1:0] window_fault;
  logic [    BLOCK_W:0] fault_block;

  assign fault_block = {1'b0, i_fault.addr[ADDR_W-1:8]};

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      logic [BLOCK_W:0] low;
      logic [BLOCK_W:0] high;
      low = {1'b0, i_ctx_cfg[i_fault.ctx].windows[w].base[ADDR_W-1:8]};
      high = {1'b0, i_ctx_cfg[i_fault.ctx].windows[w].limit[ADDR_W-1:8]};
      window_fault[w] = i_fault_valid
          && (i_fault.cause == FAULT_WINDOW_RD || i_fault.cause == FAULT_WINDOW_WR)
          && low <= high && fault_block + 1'b1 >= low && fault_block <= high + 1'b1;
    end
  end

  // Window faults
  axi_window_0_fault :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_fault[0]);

  axi_window_1_fault :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_fault[1]);

  axi_window_2_fault :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_fault[2]);

  axi_window_3_fault :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_fault[3]);

  // Stops and limits
  axi_abort_32_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_with_reads && reads_total == count_t'(32));

  axi_read_quota_and_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_quota_full && reads_total == count_t'(32));

  axi_write_quota_and_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      write_quota_full && writes_total == count_t'(16));

  // Descriptor read bounced at the head of read stream 0
  axi_cmd_read_bounce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rd_cpl_valid && i_cmd_rd_cpl.status == CPL_DISCARD && !i_stop[i_cmd_rd_cpl.ctx]);

  // Depth unit's port, which shares stream 4 with the pyramid's
  axi_depth_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_depth_cpl_valid && i_depth_cpl.status == CPL_ERROR && !i_depth_cpl.last);

  axi_depth_stop_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_depth_cpl_valid && i_depth_cpl.status == CPL_DISCARD && !i_depth_cpl.last &&
      i_stop[i_depth_cpl.ctx]);

  // Error responses
  axi_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid && i_rready && i_rresp[1]);

  axi_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_bready && i_bresp[1]);

endmodule
