// Ingress credit manager and exchange constants
package rdg_icrd_pkg;

  import rdg_pkg::*;

  // The constants serve three units, and no one unit reads all of them.
  // verilator lint_off UNUSEDPARAM

  // Revoke repeats sent after each revoke
  localparam int unsigned REVOKE_REPEATS = 2;
  localparam int unsigned REPEAT_W = $clog2(REVOKE_REPEATS + 1);

  // Register field widths
  localparam int unsigned REFRESH_PERIOD_W = 16;
  localparam int unsigned DRAIN_TIME_W = 20;

  // Records on one exchange bus and the error count of one slot
  localparam int unsigned XCH_RECORDS = 2 * NUM_OUTPUTS + IMM_CHUNKS + 1;
  localparam int unsigned XCH_ERROR_W = $clog2(XCH_PEERS * XCH_RECORDS + 1);

  // Multicast records of one row from one instance in a slot: every lane and one immediate
  localparam int unsigned MC_COUNT_W = $clog2(NUM_OUTPUTS + 2);

  // Domain index width inside the coalescer
  localparam int unsigned DOMAIN_INDEX_W = $clog2(NUM_DOMAINS);

  // Row comparison width, wide enough for any local input number
  localparam int unsigned ROW_CMP_W = (INPUT_W > GROUP_W + OUTPUT_W) ? INPUT_W : GROUP_W + OUTPUT_W;

  // Input port number of local input l of group g
  // verilator lint_on UNUSEDPARAM

  function automatic logic [ROW_CMP_W-1:0] local_row(logic [GROUP_W-1:0] group,
                                                     logic [OUTPUT_W-1:0] local_index);
    return ROW_CMP_W'(group) * ROW_CMP_W'(NUM_OUTPUTS) + ROW_CMP_W'(local_index);
  endfunction

endpackage
