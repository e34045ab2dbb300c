// Reciprocal unit latency and seed table
package asw_recip_pkg;

  localparam int MANTISSA_W = 24;
  localparam int RECIP_W = 25;
  localparam int SEED_W = 16;
  localparam int SEED_INDEX_W = 8;
  localparam int SEED_ENTRIES = 1 << SEED_INDEX_W;

  // Advancing cycles from i_valid to o_valid
  localparam int LATENCY = 15;

  typedef logic [SEED_ENTRIES-1:0][SEED_W-1:0] seed_table_t;

  // T[i] is 2^25 / (513 + 2i) rounded half up. The division runs at elaboration only.
  function automatic seed_table_t make_seed_table();
    seed_table_t table_value;
    for (int i = 0; i < SEED_ENTRIES; i++) begin
      table_value[i] = SEED_W'((((64'd1 << 26) / 64'(513 + 2 * i)) + 64'd1) >> 1);
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED_TABLE = make_seed_table();

endpackage
