// Reporting, random numbers, check codes and the shared test configuration

// Error reporting
int unsigned error_count;
int unsigned error_print_limit = 40;
int unsigned current_slot;
int current_cycle;
// phase of the current clock, -1 in a waiting clock
int current_phase;

function automatic void tb_error(string message);
  error_count++;
  if (error_count <= error_print_limit)
    $display("ERROR: slot %0d: %s", current_slot, message);
  else if (error_count == error_print_limit + 1)
    $display("ERROR: further errors are counted but not printed");
endfunction

function automatic void tb_info(string message);
  $display("[slot %0d] %s", current_slot, message);
endfunction

// Xorshift generator
// Each model owns one, so a change in one source never shifts another's stream.
class rdg_rand;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E3779B97F4A7C15 + 64'h632BE59BD9B4E019;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[47:16];
  endfunction

  function int below(int limit);
    if (limit <= 1) return 0;
    return int'(next() % limit);
  endfunction

  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  // Probability in parts per million
  function bit chance(int ppm);
    if (ppm >= 1000000) return 1;
    if (ppm <= 0) return 0;
    return int'(next() % 1000000) < ppm;
  endfunction
endclass

// Header CRC-8 (0x07, init 0xFF, over bits 31:8)
function automatic logic [7:0] crc8_of(logic [23:0] data);
  logic [7:0] crc = 8'hFF;
  for (int bit_index = 23; bit_index >= 0; bit_index--) begin
    logic feedback = crc[7] ^ data[bit_index];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

// Egress credit field CRC-4 (0x3, init 0xF, over bits 15:4)
function automatic logic [3:0] crc4_of(logic [11:0] data);
  logic [3:0] crc = 4'hF;
  for (int bit_index = 11; bit_index >= 0; bit_index--) begin
    logic feedback = crc[3] ^ data[bit_index];
    crc = {crc[2:0], 1'b0};
    if (feedback) crc ^= 4'h3;
  end
  return crc;
endfunction

// Egress header CRC-8 (0x07, init 0xFC, over bits 32:8). A clear mark steps
// the register to 0xFF, so an unmarked header has the cell header's CRC.
function automatic logic [7:0] egress_crc_of(logic [24:0] data);
  logic [7:0] crc = CRC8_EGRESS_INIT;
  for (int bit_index = 24; bit_index >= 0; bit_index--) begin
    logic feedback = crc[7] ^ data[bit_index];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

function automatic bit egress_crc_good(logic [32:0] word);
  return egress_crc_of(word[32:8]) == word[7:0];
endfunction

function automatic logic [32:0] seal_egress(logic [32:0] word);
  word[7:0] = egress_crc_of(word[32:8]);
  return word;
endfunction

function automatic cell_header_t seal_header(cell_header_t header);
  logic [31:0] word = header;
  header.crc = crc8_of(word[31:8]);
  return header;
endfunction

function automatic bit header_crc_good(logic [31:0] word);
  return crc8_of(word[31:8]) == word[7:0];
endfunction

function automatic egress_field_t seal_field(egress_field_t field);
  logic [15:0] word = field;
  field.check = crc4_of(word[15:4]);
  return field;
endfunction

function automatic bit field_check_good(logic [15:0] word);
  return crc4_of(word[15:4]) == word[3:0];
endfunction

function automatic int mod256(int value);
  return ((value % 256) + 256) % 256;
endfunction

function automatic int popcount16(logic [15:0] value);
  int count = 0;
  for (int bit_index = 0; bit_index < 16; bit_index++) count += value[bit_index];
  return count;
endfunction

// Configuration of the switch and of the outside models
// Port numbers are global. The register layer keeps the switch part equal to
// what was written into the instances.
class rdg_cfg;
  // switch registers
  bit [NUM_PORTS-1:0] port_enable;
  // An instance that has applied a drain's enable change before the others
  // differs from port_enable until all four agree.
  bit [NUM_PORTS-1:0] group_off[NUM_GROUPS];
  bit subport_mode[NUM_PORTS];
  int mc_area[NUM_GROUPS][NUM_INPUTS];
  int mc_limit[NUM_GROUPS][NUM_INPUTS];
  int uc_limit[NUM_PORTS];
  int eg_limit[NUM_PORTS][NUM_AREAS];
  int weight[NUM_PORTS][NUM_INPUTS];
  int refresh_period[NUM_GROUPS];
  int drain_time[NUM_GROUPS];
  int drain_timeout[NUM_GROUPS];
  // SHARE as written and SHARE_LIVE in use: enable, guarantee field, shift
  bit share_enable[NUM_PORTS];
  int share_g[NUM_PORTS];
  int share_k[NUM_PORTS];
  bit live_enable[NUM_PORTS];
  int live_g[NUM_PORTS];
  int live_k[NUM_PORTS];
  int recall_idle[NUM_GROUPS];

  // outside models
  int header_delay[NUM_INPUTS];
  int credit_delay[NUM_INPUTS];
  int drain_ppm[NUM_PORTS][NUM_AREAS];
  int sync_every = 1;

  function new();
    reset_registers();
    for (int port = 0; port < NUM_PORTS; port++)
      for (int area = 0; area < NUM_AREAS; area++) drain_ppm[port][area] = 1000000;
  endfunction

  function void reset_registers();
    port_enable = '0;
    for (int group = 0; group < NUM_GROUPS; group++) group_off[group] = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      subport_mode[port] = 0;
      uc_limit[port] = 1;
      share_enable[port] = 0;
      share_g[port] = 1;
      share_k[port] = 0;
      live_enable[port] = 0;
      live_g[port] = 1;
      live_k[port] = 0;
      for (int area = 0; area < NUM_AREAS; area++) eg_limit[port][area] = 1;
      for (int row = 0; row < NUM_INPUTS; row++) weight[port][row] = 1;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      refresh_period[group] = 1024;
      drain_time[group] = 1024;
      drain_timeout[group] = 'h10000;
      recall_idle[group] = 0;
      for (int row = 0; row < NUM_INPUTS; row++) begin
        mc_area[group][row] = 0;
        mc_limit[group][row] = 1;
      end
    end
  endfunction

  function bit enabled_in(int group, int port);
    return port_enable[port] && !group_off[group][port];
  endfunction

  // Enable change of one port in one instance
  function void set_enable_in(int group, int port, bit enable);
    bit effective[NUM_GROUPS];
    bit all_same = 1;
    for (int other = 0; other < NUM_GROUPS; other++) effective[other] = enabled_in(other, port);
    effective[group] = enable;
    for (int other = 0; other < NUM_GROUPS; other++) if (effective[other] != enable) all_same = 0;
    port_enable[port] = all_same ? enable : 1'b1;
    for (int other = 0; other < NUM_GROUPS; other++) group_off[other][port] = !all_same && !effective[other];
  endfunction

  function int round_trip(int input_port);
    return header_delay[input_port] + credit_delay[input_port] + 2;
  endfunction

  function int uc_area(int port, int row);
    int unicast = XP_DEPTH - mc_area[port / NUM_OUTPUTS][row];
    return subport_mode[port] ? unicast / NUM_SUBPORTS : unicast;
  endfunction

  // Limit of a domain of input row, by the rule of the coalescer
  function int domain_limit(int row, int domain);
    if (domain >= MC_DOMAIN_BASE) begin
      int group = domain - MC_DOMAIN_BASE;
      return (mc_limit[group][row] < mc_area[group][row]) ? mc_limit[group][row]
                                                          : mc_area[group][row];
    end else begin
      int port = domain / NUM_SUBPORTS;
      int area = uc_area(port, row);
      return (uc_limit[port] < area) ? uc_limit[port] : area;
    end
  endfunction

  // Dynamic sharing: the crosspoints of an output share in sub-port mode
  // with the live enable set
  function bit shares(int port);
    return subport_mode[port] && live_enable[port];
  endfunction

  function int unicast_range(int port, int row);
    return XP_DEPTH - mc_area[port / NUM_OUTPUTS][row];
  endfunction

  function int guarantee(int port, int row);
    int value = live_g[port] == 0 ? 1 : live_g[port];
    if (unicast_range(port, row) / 4 < value) value = unicast_range(port, row) / 4;
    if (uc_limit[port] < value) value = uc_limit[port];
    return value;
  endfunction

  function bit share_pending(int port);
    return share_enable[port] != live_enable[port] || share_g[port] != live_g[port] || share_k[port] != live_k[port];
  endfunction

  // SHARE_LIVE takes SHARE at a mode change apply, and while the output is
  // disabled
  function void share_to_live(int port);
    live_enable[port] = share_enable[port];
    live_g[port] = share_g[port];
    live_k[port] = share_k[port];
  endfunction

  function logic [31:0] share_word(bit enable, int g, int k);
    return {14'd0, 2'(k), 2'd0, 6'(g), 7'd0, enable};
  endfunction

  // Most credits an interface may hold of a domain
  function int credit_bound(int row, int domain);
    if (domain < MC_DOMAIN_BASE && shares(domain / NUM_SUBPORTS)) return uc_limit[domain / NUM_SUBPORTS];
    return domain_limit(row, domain);
  endfunction

  // Live domains get a grant; sub-ports 1 to 3 of a port-mode output are
  // not live
  function bit domain_live(int row, int domain);
    int group = (domain >= MC_DOMAIN_BASE) ? domain - MC_DOMAIN_BASE : domain / NUM_SUBPORTS / NUM_OUTPUTS;
    if (!enabled_in(group, row)) return 0;
    if (domain >= MC_DOMAIN_BASE) return mc_area[group][row] != 0;
    return enabled_in(group, domain / NUM_SUBPORTS) && !domain_unused(domain);
  endfunction

  function bit domain_unused(int domain);
    if (domain >= MC_DOMAIN_BASE) return 0;
    return !subport_mode[domain / NUM_SUBPORTS] && (domain % NUM_SUBPORTS) != 0;
  endfunction

  function int uc_domain_of(int port, int subport);
    return port * NUM_SUBPORTS + (subport_mode[port] ? subport : 0);
  endfunction
endclass

// One item, from its ingress queue to its last egress copy
class rdg_cell;
  static int unsigned next_id = 1;
  int unsigned id;
  int input_port;
  bit multicast;
  bit marker;
  int group;
  logic [BITMAP_W-1:0] bitmap;
  int cls;
  int subport_field;
  int subport;          // sub-port of the domain and queue
  int port;             // unicast destination port
  int domain;
  bit credited;
  bit counted;
  string fault;
  cell_header_t header;

  int send_slot;
  int core_slot;
  bit accepted;
  bit [NUM_PORTS-1:0] pending;
  bit [NUM_PORTS-1:0] lost_copies;
  int addr;
  bit immediate;
  bit flushed;
  bit uncertain;

  function new();
    id = next_id++;
    domain = -1;
    credited = 1;
    fault = "";
  endfunction

  // Ports of the fan-out, before the arrival checks filter it
  function bit [NUM_PORTS-1:0] fan_out();
    bit [NUM_PORTS-1:0] ports = '0;
    if (marker) return ports;
    if (!multicast) begin
      ports[port] = 1'b1;
      return ports;
    end
    for (int index = 0; index < NUM_OUTPUTS; index++) if (bitmap[index]) ports[group * NUM_OUTPUTS + index] = 1'b1;
    return ports;
  endfunction

  function string describe();
    if (marker) return $sformatf("plane marker %0d (input %0d)", id, input_port);
    return $sformatf("cell %0d (input %0d, %s port %0d, sub-port %0d, class %0d)", id, input_port,
                     multicast ? "mc group" : "uc", multicast ? group : port, subport, cls);
  endfunction
endclass
