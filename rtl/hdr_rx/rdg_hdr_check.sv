// Checks and filters one captured cell header, combinationally
//
// The checks run in the order of the arrival path, and the first one that fails decides.
// A plane marker (a good unicast header with an empty bitmap) stops the checks before the
// enable, so it raises nothing here and only reaches the left bit of its input. Losing a
// disabled output's bit is not a drop by itself, so that event can come with an arrival, or
// with an immediate release when a multicast is left with no bit.

`include "rdg_assert.svh"

module rdg_hdr_check
  import rdg_pkg::*;
(
    input  logic                           valid_i,
    input  cell_header_t                   hdr_i,
    input  logic         [    GROUP_W-1:0] group_id_i,
    input  logic                           input_enable_i,
    input  logic         [NUM_OUTPUTS-1:0] output_enable_i,
    input  logic         [NUM_OUTPUTS-1:0] subport_mode_i,
    input  logic         [NUM_OUTPUTS*NUM_SUBPORTS:0] granted_i,
    output arrival_t                       arrival_o,
    output logic                           immediate_o,
    output logic                           crc_error_o,
    output logic                           disabled_input_o,
    output logic                           disabled_output_o,
    output logic                           malformed_o,
    output logic                           mc_empty_o,
    output logic                           marker_o,
    output logic                           crc_bad_o
);

  localparam int unsigned CoveredWidth = $bits(cell_header_t) - 8;

  logic [            7:0] computed_crc;
  logic                   crc_ok;
  logic                   unicast;
  logic [NUM_OUTPUTS-1:0] local_bits;
  logic                   upper_bits;
  logic [NUM_OUTPUTS-1:0] below;
  logic                   single_bit;
  logic [NUM_OUTPUTS-1:0] fanout;
  logic                   enabled;
  logic                   ours;
  logic                   malformed;
  logic                   well_formed;
  logic                   fanout_empty;
  logic                   subport_mode;
  logic                   marker;
  logic [NUM_OUTPUTS-1:0] unicast_granted;
  logic                   granted;

  // Header CRC
  rdg_crc8 #(
      .DATA_WIDTH(CoveredWidth)
  ) u_crc (
      .data_i(hdr_i[$bits(cell_header_t)-1:8]),
      .crc_o (computed_crc)
  );

  assign crc_ok = computed_crc == hdr_i.crc;

  // Bitmap shape
  assign unicast = hdr_i.cell_type == CELL_UNICAST;
  assign local_bits = hdr_i.bitmap[NUM_OUTPUTS-1:0];

  if (NUM_OUTPUTS < BITMAP_W) begin : g_upper
    assign upper_bits = |hdr_i.bitmap[BITMAP_W-1:NUM_OUTPUTS];
  end else begin : g_no_upper
    assign upper_bits = 1'b0;
  end

  // Two or more bits are set when a set bit has another set bit below it.
  always_comb begin
    below = local_bits << 1;
    for (int unsigned step = 1; step < NUM_OUTPUTS; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign single_bit = (local_bits != '0) && ((local_bits & below) == '0);

  // Domain granted
  // Until its domain is granted after an enable, a header can only come from credits
  // that were revoked, so it is dropped like one from a disabled input.
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_granted
    logic [SUBPORT_W-1:0] subport;

    assign subport = subport_mode_i[o] ? hdr_i.subport : '0;
    assign unicast_granted[o] = granted_i[o*NUM_SUBPORTS+int'(subport)];
  end

  assign granted = unicast ? ((fanout & unicast_granted) != '0)
                           : granted_i[NUM_OUTPUTS*NUM_SUBPORTS];

  // Plane marker
  assign marker = valid_i && crc_ok && unicast && (hdr_i.bitmap == '0);
  assign marker_o = marker;
  assign crc_bad_o = valid_i && !crc_ok;

  // Checks in order
  assign enabled = valid_i && input_enable_i && !marker;
  assign disabled_input_o = (valid_i && !input_enable_i && !marker)
                         || (well_formed && !fanout_empty && !granted);
  assign crc_error_o = enabled && !crc_ok;
  assign ours = enabled && crc_ok && (hdr_i.group == group_id_i);
  assign malformed = upper_bits || (unicast && !single_bit);
  assign malformed_o = ours && malformed;
  assign well_formed = ours && !malformed;

  // Output filter
  assign fanout = local_bits & output_enable_i;
  assign fanout_empty = fanout == '0;
  assign disabled_output_o = well_formed && ((local_bits & ~output_enable_i) != '0);
  assign mc_empty_o = well_formed && !unicast && fanout_empty;
  assign immediate_o = mc_empty_o;

  // Arrival record
  // The sub-port only matters for a unicast to an output in sub-port mode. A unicast
  // fan-out has one bit here, so the AND-OR picks that output's mode.
  assign subport_mode = (fanout & subport_mode_i) != '0;

  always_comb begin
    arrival_o = '0;
    if (well_formed && !fanout_empty && granted) begin
      arrival_o.valid = 1'b1;
      arrival_o.cell_type = hdr_i.cell_type;
      arrival_o.fanout = fanout;
      arrival_o.cls = hdr_i.cls;
      arrival_o.subport = (unicast && subport_mode) ? hdr_i.subport : '0;
    end
  end

  `RDG_ASSERT_INIT(a_outputs_fit_bitmap, NUM_OUTPUTS <= BITMAP_W)

endmodule
