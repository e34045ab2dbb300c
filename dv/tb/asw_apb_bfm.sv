// APB4 requester with checked transfers
//
// A task called just after a clock edge starts its setup phase in that cycle and returns just after
// the edge that completes the transfer, so calls can run back to back. Outputs change one time unit
// after the edge, because Verilator 5.052 lost a nonblocking PSEL set when the previous transfer's
// clear was pending in the same time step.
module asw_apb_bfm #(
    parameter int ADDR_W = 16,
    parameter int MAX_WAIT = 64,
    parameter int DRIVE_DELAY = 1,
    parameter int MAX_MESSAGES = 200,
    parameter string NAME = "apb"
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [ADDR_W-1:0] o_paddr,
    output logic [      31:0] o_pwdata,
    output logic [       3:0] o_pstrb,
    output logic [       2:0] o_pprot,
    input  logic [      31:0] i_prdata,
    input  logic              i_pready,
    input  logic              i_pslverr
);

  logic [31:0] last_read_data;
  bit last_slave_error;
  int error_count = 0;
  int expected_error_count = 0;
  int transfers = 0;
  int wait_states = 0;
  bit expect_errors = 1'b0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  task automatic set_expect_errors(input bit on);
    expect_errors = on;
  endtask

  function automatic void report(input string message);
    if (expect_errors) begin
      expected_error_count++;
      $display("%s: expected checker error at %0t: %s", NAME, $time, message);
    end else begin
      error_count++;
      if (error_count <= MAX_MESSAGES) $error("%s: %s", NAME, message);
      if (error_count == MAX_MESSAGES)
        $display("%s: further errors are counted but not shown", NAME);
    end
  endfunction

  // One transfer; the block has no wait states, so each one is reported
  task automatic transfer(input bit is_write, input logic [ADDR_W-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strobe);
    int waited = 0;
    #(DRIVE_DELAY);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = is_write;
    o_paddr = addr;
    o_pwdata = is_write ? data : 32'h0;
    o_pstrb = is_write ? strobe : 4'h0;
    o_pprot = 3'b000;
    @(posedge i_clk);
    if (!i_rst_n) report($sformatf("transfer to %h started while reset is asserted", addr));
    #(DRIVE_DELAY);
    o_penable = 1'b1;
    forever begin
      @(posedge i_clk);
      if (i_pready) break;
      waited++;
      if (waited == MAX_WAIT) begin
        report($sformatf("no PREADY for %0d cycles at %h", MAX_WAIT, addr));
        break;
      end
    end
    if (waited > 0) begin
      wait_states += waited;
      report($sformatf("%0d wait states at %h", waited, addr));
    end
    last_read_data   = i_prdata;
    last_slave_error = i_pslverr;
    transfers++;
    #(DRIVE_DELAY);
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic write_strb(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, input bit expect_error = 1'b0);
    transfer(1'b1, addr, data, strobe);
    if (last_slave_error != expect_error) begin
      report($sformatf(
             "write %h data %h strobe %b: PSLVERR %0d, expected %0d",
             addr,
             data,
             strobe,
             last_slave_error,
             expect_error
             ));
    end
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input bit expect_error = 1'b0);
    write_strb(addr, data, 4'hf, expect_error);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      input bit expect_error = 1'b0);
    transfer(1'b0, addr, 32'h0, 4'h0);
    data = last_read_data;
    if (last_slave_error != expect_error) begin
      report($sformatf("read %h: PSLVERR %0d, expected %0d", addr, last_slave_error, expect_error));
    end
  endtask

  // Read and compare under a mask
  task automatic read_check(input logic [ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      report($sformatf("read %h: %h, expected %h mask %h", addr, data, expected, mask));
    end
  endtask

endmodule
