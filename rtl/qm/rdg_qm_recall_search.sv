// First set bit of the part above the recall pointer and of the whole, for one picker stage

module rdg_qm_recall_search #(
    parameter  int unsigned N          = 16,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [         N-1:0] upper_i,
    input  logic [         N-1:0] all_i,
    output logic                  upper_valid_o,
    output logic [IndexWidth-1:0] upper_index_o,
    output logic                  all_valid_o,
    output logic [IndexWidth-1:0] all_index_o
);

  // The picker uses only the index outputs of the first-one finders
  // verilator lint_off PINCONNECTEMPTY

  rdg_find_first #(
      .N(N)
  ) u_upper (
      .in_i    (upper_i),
      .valid_o (upper_valid_o),
      .onehot_o(),
      .index_o (upper_index_o)
  );

  rdg_find_first #(
      .N(N)
  ) u_all (
      .in_i    (all_i),
      .valid_o (all_valid_o),
      .onehot_o(),
      .index_o (all_index_o)
  );

  // verilator lint_on PINCONNECTEMPTY

endmodule
