// Checks one egress credit field: CRC-4 over bits 15:4 and a valid area

`include "rdg_assert.svh"

module rdg_ecf_check
  import rdg_pkg::*;
(
    input  logic           valid_i,
    input  egress_field_t  field_i,
    output egress_report_t report_o,
    output logic           error_o
);

  localparam int unsigned CoveredWidth = $bits(egress_field_t) - 4;

  logic [3:0] check;
  logic       good;

  rdg_crc4 #(
      .DATA_WIDTH(CoveredWidth)
  ) u_crc (
      .data_i(field_i[$bits(egress_field_t)-1:4]),
      .crc_o (check)
  );

  assign good = (check == field_i.check) && (field_i.area <= AREA_W'(MC_AREA_INDEX));
  assign error_o = valid_i && !good;

  always_comb begin
    report_o = '0;
    if (valid_i && good) begin
      report_o.valid = 1'b1;
      report_o.area  = field_i.area;
      report_o.total = field_i.total;
      report_o.empty = field_i.empty;
    end
  end

  `RDG_ASSERT_INIT(a_area_fits, MC_AREA_INDEX < (1 << AREA_W))

endmodule
