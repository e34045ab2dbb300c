// Hooks between the unit testbenches and their shared memory port model
package asw_unit_mem_pkg;

  import asw_axi_pkg::*;

  // Each testbench keeps its own memory image and checks, and hands the model
  // an object of a class derived from this one
  virtual class asw_unit_mem_store;

    // Data of one read beat
    pure virtual function beat_t read_beat(int port, mem_req_t req, int beat);

    // One write beat, called when the beat lands in memory
    pure virtual function void write_beat(mem_req_t req, int beat, wr_beat_t data,
                                          cpl_status_e status);

    // Protocol errors found by the model
    pure virtual function void error(string message);

    // Burst status at the request, CPL_DISCARD for a burst that is never issued
    virtual function cpl_status_e accept_read(int port, mem_req_t req);
      return CPL_OK;
    endfunction

    virtual function cpl_status_e accept_write(mem_req_t req);
      return CPL_OK;
    endfunction

    // Status of each read beat as it is sent
    virtual function cpl_status_e read_status(int port, mem_req_t req, int beat,
                                              cpl_status_e status);
      return status;
    endfunction

    // Status of a write completion as it is sent
    virtual function cpl_status_e write_status(mem_req_t req, cpl_status_e status);
      return status;
    endfunction

  endclass

endpackage
