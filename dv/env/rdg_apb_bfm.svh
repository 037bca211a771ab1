// APB4 master and the register map

localparam int REG_ID = 'h000;
localparam int REG_CONFIG = 'h004;
localparam int REG_STATUS = 'h008;
localparam int REG_COMMIT = 'h00C;
localparam int REG_PORT_EN_LO = 'h010;
localparam int REG_PORT_EN_HI = 'h014;
localparam int REG_SUBPORT_MODE = 'h018;
localparam int REG_REFRESH_PERIOD = 'h01C;
localparam int REG_DRAIN_TIME = 'h020;
localparam int REG_DRAIN_TIMEOUT = 'h024;
localparam int REG_DRAIN_REQ = 'h028;
localparam int REG_DRAIN_STATUS = 'h02C;
localparam int REG_SCRUB_CTRL = 'h030;
localparam int REG_ERR_INJECT = 'h034;
localparam int REG_IRQ_STATUS = 'h040;
localparam int REG_IRQ_ENABLE = 'h044;
localparam int REG_IRQ_TEST = 'h048;
localparam int REG_VIOLATION_CAPTURE = 'h050;
localparam int REG_RAM_ERROR_CAPTURE = 'h054;
localparam int REG_RECALL_IDLE = 'h058;
localparam int REG_COUNTERS = 'h100;
localparam int REG_CNT_SHAPED = 'h180;
localparam int REG_CNT_MARKED = 'h1C0;
localparam int REG_CNT_CRC_INPUT = 'h200;
localparam int REG_MC_AREA = 'h300;
localparam int REG_MC_LIMIT = 'h400;
localparam int REG_UC_LIMIT = 'h500;
localparam int REG_EG_LIMIT = 'h580;
localparam int REG_CLASS_MODE = 'h600;
localparam int REG_CLASS_MIN_BW = 'h604;
localparam int REG_MARK = 'h700;
localparam int REG_SHARE = 'h740;
localparam int REG_SHARE_LIVE = 'h780;
localparam int REG_CNT_LOAN = 'hB00;
localparam int REG_CNT_TAKE = 'hB40;
localparam int REG_CNT_RECALL = 'hB80;
localparam int REG_FENCE = 'h800;
localparam int REG_SHAPE = 'h900;
localparam int REG_WRR_WEIGHT = 'h1000;
localparam logic [31:0] ID_VALUE = 32'h52444701;

class rdg_apb;
  virtual rdg_chip_if vif;
  std::semaphore lock;
  rdg_rand rng;
  int unsigned accesses;
  // slot and phase of the last access phase
  int end_slot;
  int end_phase;
  // writes that the sharing model follows, whoever makes them
  rdg_share_model share;
  // accesses that the plane model checks or follows, and the setup clock
  // of the last access
  rdg_plane_model plane;
  int setup_cycle;

  function new(virtual rdg_chip_if vif, longint unsigned seed);
    this.vif = vif;
    lock = new(1);
    rng = new(seed);
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Setup phase in the first clock, access phase in the second; pready must
  // be high, so the transfer ends there
  task access(bit write, int group, int offset, logic [31:0] write_data, logic [3:0] strobe,
              output logic [31:0] read_data, output bit error);
    lock.get();
    transfer(write, group, offset, write_data, strobe, read_data, error);
    lock.put();
  endtask

  // One transfer from the next clock on, with the bus already held
  task transfer(bit write, int group, int offset, logic [31:0] write_data, logic [3:0] strobe,
                output logic [31:0] read_data, output bit error);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = {2'(group), 16'(offset)};
    vif.pwdata = write ? write_data : 32'(rng.next());
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'(rng.below(8));
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    end_slot = current_slot;
    end_phase = current_phase;
    setup_cycle = current_cycle - 1;
    if (vif.pready !== 1'b1)
      tb_error($sformatf("APB: pready is %b in the access phase of offset %h", vif.pready, offset));
    read_data = vif.prdata;
    error = vif.pslverr === 1'b1;
    if (write && !error && share != null) share.note_write(group, offset, write_data, strobe, end_slot, end_phase);
    if (plane != null && !error) begin
      if (write && strobe[1]) plane.note_write(group, offset, write_data, setup_cycle);
      if (!write) plane.note_read(group, offset, setup_cycle, vif.prdata);
    end
    @(negedge vif.clk);
    idle();
    accesses++;
  endtask

  // A write whose access phase is the given phase of the given slot, which
  // must still be ahead. Slots are counted without waiting clocks.
  task write_at(int group, int offset, logic [31:0] data, int slot, int phase);
    int slot_clocks = SLOT_CYCLES;
    int access_clock = slot * slot_clocks + phase;
    logic [31:0] unused;
    bit error;
    lock.get();
    @(posedge vif.clk);
    while (int'(current_slot) * slot_clocks + current_phase < access_clock - 2) @(posedge vif.clk);
    if (int'(current_slot) * slot_clocks + current_phase != access_clock - 2)
      tb_error($sformatf("APB: write of instance %0d offset %h meant for phase %0d of slot %0d, and the bus was free only in phase %0d of slot %0d",
                         group, offset, phase, slot, current_phase, current_slot));
    transfer(1, group, offset, data, 4'hF, unused, error);
    lock.put();
    if (error) tb_error($sformatf("APB: write of instance %0d offset %h gave pslverr", group, offset));
    if (end_slot != slot || end_phase != phase)
      tb_error($sformatf("APB: write of instance %0d offset %h ended in phase %0d of slot %0d, meant for phase %0d of slot %0d",
                         group, offset, end_phase, end_slot, phase, slot));
  endtask

  task write(int group, int offset, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit error;
    access(1, group, offset, data, strobe, unused, error);
    if (error) tb_error($sformatf("APB: write of instance %0d offset %h gave pslverr", group, offset));
  endtask

  task read(int group, int offset, output logic [31:0] data);
    bit error;
    access(0, group, offset, '0, 4'h0, data, error);
    if (error) tb_error($sformatf("APB: read of instance %0d offset %h gave pslverr", group, offset));
  endtask
endclass

// Register layer: writes a plan into the four instances and keeps the
// testbench copy in step
class rdg_regs;
  rdg_apb apb;
  rdg_cfg cfg;
  rdg_share_model share;
  rdg_plane_model plane;

  function new(rdg_apb apb, rdg_cfg cfg);
    this.apb = apb;
    this.cfg = cfg;
  endfunction

  function int clamp_limit(int value);
    value &= 255;
    return value == 0 ? 1 : value;
  endfunction

  task program_plan(rdg_cfg plan);
    logic [31:0] data;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [31:0] modes = '0;
      apb.write(group, REG_REFRESH_PERIOD, 32'(plan.refresh_period[group]));
      cfg.refresh_period[group] = plan.refresh_period[group] == 0 ? 1 : plan.refresh_period[group];
      apb.write(group, REG_DRAIN_TIME, 32'(plan.drain_time[group]));
      cfg.drain_time[group] = plan.drain_time[group];
      for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
        int port = group * NUM_OUTPUTS + output_index;
        modes[output_index] = plan.subport_mode[port];
        cfg.subport_mode[port] = plan.subport_mode[port];
        apb.write(group, REG_UC_LIMIT + 4 * output_index, 32'(plan.uc_limit[port]));
        cfg.uc_limit[port] = clamp_limit(plan.uc_limit[port]);
        data = '0;
        for (int area = 0; area < NUM_SUBPORTS; area++) begin
          data[8*area +: 8] = 8'(plan.eg_limit[port][area]);
          cfg.eg_limit[port][area] = clamp_limit(plan.eg_limit[port][area]);
        end
        apb.write(group, REG_EG_LIMIT + 8 * output_index, data);
        apb.write(group, REG_EG_LIMIT + 8 * output_index + 4, 32'(plan.eg_limit[port][MC_AREA_INDEX]));
        cfg.eg_limit[port][MC_AREA_INDEX] = clamp_limit(plan.eg_limit[port][MC_AREA_INDEX]);
      end
      apb.write(group, REG_SUBPORT_MODE, modes);
      for (int row = 0; row < NUM_INPUTS; row++) begin
        apb.write(group, REG_MC_AREA + 4 * row, 32'(plan.mc_area[group][row]));
        cfg.mc_area[group][row] = plan.mc_area[group][row];
        apb.write(group, REG_MC_LIMIT + 4 * row, 32'(plan.mc_limit[group][row]));
        cfg.mc_limit[group][row] = clamp_limit(plan.mc_limit[group][row]);
      end
      for (int word = 0; word < NUM_OUTPUTS * NUM_INPUTS / 4; word++) begin
        data = '0;
        for (int lane = 0; lane < 4; lane++) begin
          int byte_index = 4 * word + lane;
          int port = group * NUM_OUTPUTS + byte_index / NUM_INPUTS;
          int row = byte_index % NUM_INPUTS;
          data[8*lane +: 8] = 8'(plan.weight[port][row]);
          cfg.weight[port][row] = clamp_limit(plan.weight[port][row]);
        end
        apb.write(group, REG_WRR_WEIGHT + 4 * word, data);
      end
      apb.write(group, REG_IRQ_ENABLE, 32'h1FF);
      apb.write(group, REG_COMMIT, 32'h1);
    end
    for (int group = 0; group < NUM_GROUPS; group++) wait_commit(group);
  endtask

  task wait_commit(int group);
    logic [31:0] data;
    for (int attempt = 0; attempt < 20; attempt++) begin
      apb.read(group, REG_COMMIT, data);
      if (data[0] == 1'b0) return;
    end
    tb_error($sformatf("instance %0d: COMMIT still reads 1", group));
  endtask

  task set_port_enable(bit [NUM_PORTS-1:0] mask);
    logic [63:0] wide = 64'(mask);
    if (plane != null) begin
      bit [NUM_PORTS-1:0] old[NUM_GROUPS];
      for (int group = 0; group < NUM_GROUPS; group++)
        for (int port = 0; port < NUM_PORTS; port++) old[group][port] = cfg.enabled_in(group, port);
      plane.enable_write_start(mask, old);
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      apb.write(group, REG_PORT_EN_HI, wide[63:32]);
      apb.write(group, REG_PORT_EN_LO, wide[31:0]);
    end
    if (plane != null) plane.enable_write_end(current_slot);
    if (share != null)
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!mask[port] || cfg.port_enable[port]) continue;
        share.apply_reset_column(port);
        for (int group = 0; group < NUM_GROUPS; group++) share.apply_reset_row(group, port);
      end
    cfg.port_enable = mask;
    for (int group = 0; group < NUM_GROUPS; group++) cfg.group_off[group] = '0;
  endtask

  // PORT_EN_LO of one instance, with its access phase in the given phase
  // of the given slot. The other instances keep their enables until they
  // are written.
  task set_port_enable_in(int group, bit [NUM_PORTS-1:0] mask, int slot, int phase);
    logic [63:0] wide = 64'(mask);
    bit [NUM_PORTS-1:0] old[NUM_GROUPS];
    for (int other = 0; other < NUM_GROUPS; other++)
      for (int port = 0; port < NUM_PORTS; port++) old[other][port] = cfg.enabled_in(other, port);
    for (int port = 32; port < NUM_PORTS; port++)
      if (mask[port] && !old[group][port]) tb_error($sformatf("timed enable of port %0d, above PORT_EN_LO", port));
    if (plane != null) plane.enable_write_start(mask, old);
    apb.write_at(group, REG_PORT_EN_LO, wide[31:0], slot, phase);
    if (plane != null) plane.enable_write_end(current_slot);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!mask[port] || old[group][port]) continue;
      cfg.set_enable_in(group, port, 1);
      if (share == null) continue;
      share.apply_reset_row(group, port);
      if (port / NUM_OUTPUTS == group) share.apply_reset_column(port);
    end
  endtask

  task set_drain_timeout(int group, int slots);
    apb.write(group, REG_DRAIN_TIMEOUT, 32'(slots));
    cfg.drain_timeout[group] = slots;
  endtask

  task wait_init_done();
    logic [31:0] data;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int attempt = 0;
      do begin
        apb.read(group, REG_STATUS, data);
        attempt++;
      end while (!data[0] && attempt < 50);
      if (!data[0]) tb_error($sformatf("instance %0d: STATUS.INIT_DONE never set", group));
    end
  endtask
endclass
