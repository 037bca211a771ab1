// Class choice for one destination

`include "rdg_assert.svh"

module rdg_oarb_class
  import rdg_pkg::*;
(
    input  logic [NUM_CLASSES-1:0]      backlog_i,
    // verilator lint_off UNUSEDSIGNAL
    // Settings of the multi-layer scheduler, which will replace strict priority here
    input  logic [NUM_CLASSES-1:0]      strict_i,
    input  logic [NUM_CLASSES-1:0][7:0] min_bandwidth_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        valid_o,
    output logic [NUM_CLASSES-1:0]      class_onehot_o,
    output logic [    CLASS_W-1:0]      class_o
);

  // Strict priority, class 0 first
  rdg_find_first #(
      .N(NUM_CLASSES)
  ) u_first (
      .in_i    (backlog_i),
      .valid_o (valid_o),
      .onehot_o(class_onehot_o),
      .index_o (class_o)
  );

  `RDG_ASSERT_INIT(a_class_width, NUM_CLASSES == (1 << CLASS_W))

endmodule
