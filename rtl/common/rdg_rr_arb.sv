// Round-robin arbiter, combinational
//
// The request at pointer_i has the highest priority and priority falls with the index,
// wrapping around. We search the requests at or above the pointer and all requests in
// parallel, and take the first search when it finds anything. The caller keeps the
// pointer, normally moving it to one past the grant.

`include "rdg_assert.svh"

module rdg_rr_arb #(
    parameter int unsigned N = 8,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [         N-1:0] req_i,
    input  logic [IndexWidth-1:0] pointer_i,
    output logic                  valid_o,
    output logic [         N-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  logic [         N-1:0] upper_mask;
  logic [         N-1:0] upper_req;
  logic                  upper_valid;
  logic [         N-1:0] upper_grant;
  logic [IndexWidth-1:0] upper_index;
  logic                  any_valid;
  logic [         N-1:0] any_grant;
  logic [IndexWidth-1:0] any_index;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_mask[i] = IndexWidth'(i) >= pointer_i;
    end
  end

  assign upper_req = req_i & upper_mask;

  rdg_find_first #(
      .N(N)
  ) u_upper (
      .in_i    (upper_req),
      .valid_o (upper_valid),
      .onehot_o(upper_grant),
      .index_o (upper_index)
  );

  rdg_find_first #(
      .N(N)
  ) u_any (
      .in_i    (req_i),
      .valid_o (any_valid),
      .onehot_o(any_grant),
      .index_o (any_index)
  );

  assign valid_o = any_valid;
  assign grant_o = upper_valid ? upper_grant : any_grant;
  assign grant_index_o = upper_valid ? upper_index : any_index;

  `RDG_ASSERT_INIT(a_n_positive, N > 0)

endmodule
