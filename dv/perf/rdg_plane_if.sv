// Plane markers for the header pins, and the drained bits kept from the model

interface rdg_plane_if;
  import rdg_pkg::*;

  logic [NUM_INPUTS-1:0] marker_valid;
  cell_header_t [NUM_INPUTS-1:0] marker;
  logic hide_drained;
endinterface
