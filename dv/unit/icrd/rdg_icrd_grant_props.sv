// Walk choice of the grant walker against the fresh matrix of phase 5, bound to rdg_icrd_grant

module rdg_icrd_grant_props
  import rdg_pkg::*;
#(
    parameter int unsigned RowDomains = NUM_OUTPUTS * NUM_SUBPORTS + 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [SLOT_CYCLES-1:0]                phase_i,
    input logic [NUM_INPUTS-1:0][RowDomains-1:0] fresh_i,
    input logic                                  choose_set_i,
    input logic                                  row_found_i,
    input logic [INPUT_W-1:0]                    row_first_i,
    input logic [RowDomains-1:0]                 candidates_i
);

  // A walk choice takes its row at phase 5 and its candidates at phase 6. We keep the fresh
  // matrix that phase 5 saw, because a setting can reach the live registers in phase 6.
  logic [NUM_INPUTS-1:0][RowDomains-1:0] fresh_seen_q;
  logic                                  check_q;
  logic                                  row_ok_q;
  logic [RowDomains-1:0]                 expected_q;
  logic [INPUT_W-1:0]                    row_q;
  logic                                  first_found;
  logic [INPUT_W-1:0]                    first_row;

  always_comb begin
    first_found = 1'b0;
    first_row = '0;
    for (int i = NUM_INPUTS - 1; i >= 0; i--) begin
      if (|fresh_seen_q[i]) begin
        first_found = 1'b1;
        first_row = INPUT_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_seen_q <= '0;
      check_q      <= 1'b0;
      row_ok_q     <= 1'b0;
      expected_q   <= '0;
      row_q        <= '0;
    end else begin
      if (phase_i[5]) fresh_seen_q <= fresh_i;
      check_q    <= phase_i[6] && row_found_i && !choose_set_i;
      row_ok_q   <= first_found && first_row == row_first_i;
      expected_q <= fresh_seen_q[row_first_i];
      row_q      <= row_first_i;
    end
  end

  // Walk choices checked since reset, read by the testbench
  int unsigned checks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checks <= 0;
    else if (check_q) checks <= checks + 1;
  end

  a_walk_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q |-> row_ok_q)
  else $error("walk row %0d is not the first row with a fresh domain at phase 5", row_q);

  a_walk_candidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q |-> candidates_i == expected_q)
  else $error("walk candidates of row %0d are %b, the fresh domains of phase 5 are %b", row_q,
              candidates_i, expected_q);

endmodule
