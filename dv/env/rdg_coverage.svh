// Cover points of the chip-level test plan

typedef enum int {
  REASON_ACCEPT,
  REASON_DISABLED_INPUT,
  REASON_CRC,
  REASON_MALFORMED,
  REASON_DISABLED_OUTPUT,
  REASON_VIOLATION,
  REASON_MC_EMPTY,
  REASON_NOT_GRANTED
} arrival_reason_e;

class rdg_coverage;
  covergroup grant_cg with function sample(int round_trip, int limit, bit subport_mode, bit resync);
    round_trip_cp: coverpoint round_trip {
      bins shortest = {2};
      bins short_range = {[3:8]};
      bins middle = {[9:32]};
      bins long_range = {[33:63]};
      bins longest = {64};
    }
    limit_cp: coverpoint limit {
      bins one = {1};
      bins few = {[2:7]};
      bins subport_area = {8};
      bins many = {[9:31]};
      bins port_area = {32};
    }
    mode_cp: coverpoint subport_mode;
    kind_cp: coverpoint resync;
    limit_mode: cross limit_cp, mode_cp;
  endgroup

  covergroup departure_cg with function sample(int dest, int cls, int latency, bit subport_mode);
    dest_cp: coverpoint dest {
      bins subport[] = {[0:3]};
      bins multicast = {4};
    }
    class_cp: coverpoint cls { bins classes[] = {[0:7]}; }
    latency_cp: coverpoint latency {
      bins two = {2};
      bins three = {3};
      bins queued = {[4:16]};
      bins long_wait = {[17:$]};
    }
    mode_cp: coverpoint subport_mode;
    dest_mode: cross dest_cp, mode_cp;
  endgroup

  covergroup arrival_cg with function sample(arrival_reason_e reason, bit multicast);
    reason_cp: coverpoint reason;
    type_cp: coverpoint multicast;
  endgroup

  covergroup event_cg with function sample(int kind);
    kind_cp: coverpoint kind {
      bins reset_in_traffic = {0};
      bins strobe_out_of_phase = {1};
      bins egress_blocked = {2};
      bins ingress_revoke = {3};
      bins credit_field_error = {4};
    }
  endgroup

  function new();
    grant_cg = new();
    departure_cg = new();
    arrival_cg = new();
    event_cg = new();
  endfunction
endclass
