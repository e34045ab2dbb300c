// Design state that the testbench sees through bound probes; stays clear on a netlist
package asw_tb_probe_pkg;

  // Scheduler o_boost, [unit][context] with the depth unit
  logic [4:0][7:0] boost;
  bit boost_visible = 1'b0;

  // Scheduler segment state for the stop and boost checks, [unit][context] with the depth unit
  logic [4:0][7:0] offered;
  logic [4:0][7:0] running;
  logic [7:0] stream_job;
  bit sched_visible = 1'b0;

  // Command processor's stop, engine idle and units holding a context
  logic [7:0] cmd_stop;
  logic [7:0] ctx_idle;
  logic [7:0] cmd_unit_busy;
  bit cmd_visible = 1'b0;

  // Descriptor requests that the engine's port accepts, one bit a context
  logic [7:0] fetch_accept;

  // Write streams of the AXI ID map, 0 to 5
  localparam int WRITE_STREAMS = 6;

  // Scheduler unit of each AXI read and write stream, -1 for the command processor's
  function automatic int read_unit(input int stream);
    case (stream)
      1, 2: return 3;
      3: return 2;
      4: return 0;
      5, 6, 7: return 1;
      default: return -1;
    endcase
  endfunction

  function automatic int write_unit(input int stream);
    case (stream)
      1: return 3;
      2: return 2;
      3: return 0;
      4: return 1;
      5: return 4;
      default: return -1;
    endcase
  endfunction

endpackage
