// Credit invariant of one domain of one local input
//
// Outside the window from a revoke to its grant, the interface's credits, plus the cells
// in flight to the core and occupied, plus the credits in flight back ((T - L) mod 256 with
// T the coalescer's total and L the last total the interface took) equal the domain's
// limit. The caller gives the interface's view and the settled flag, and the check is made
// at the end of phase 3, when every record of earlier slots has reached T and the update of
// the slot has reached the interface. Each property comes as a one-expression assertion for
// the proof (FORMAL) and as concurrent SVA for the simulator.

module rdg_icrd_credit_props
  import rdg_pkg::*;
#(
    parameter int unsigned COUNT_BITS = 16
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   check_i,
    input logic                   settled_i,
    input logic [ COUNT_BITS-1:0] credits_i,
    input logic [ COUNT_BITS-1:0] occupied_i,
    input logic [    TOTAL_W-1:0] total_i,
    input logic [    TOTAL_W-1:0] last_i,
    input logic [ COUNT_BITS-1:0] limit_i
);

  logic [TOTAL_W-1:0] returning;
  logic [COUNT_BITS+1:0] sum;
  logic invariant;

  assign returning = total_i - last_i;
  assign sum = (COUNT_BITS + 2)'(credits_i) + (COUNT_BITS + 2)'(occupied_i)
             + (COUNT_BITS + 2)'(returning);
  assign invariant = sum == (COUNT_BITS + 2)'(limit_i);

`ifdef FORMAL
  a_credit_invariant : assert property (@(posedge clk_i) !rst_ni || !(check_i && settled_i) || invariant);
`else
  a_credit_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_i && settled_i |-> invariant)
  else $error("credits %0d + occupied %0d + returning %0d != limit %0d", credits_i, occupied_i,
              returning, limit_i);
`endif

endmodule
