// Marking registers of the four instances, kept in step with the model
//
// Tests use marking through env.mark_regs and env.model.marks:
//
//   env.mark_regs.set(port, class_mask, contention, uc_backlog, mc_backlog)
//       writes MARK[o] of a global port to its shadow, in the chip and the model
//   env.mark_regs.set_all(...)           the same for every port
//   env.mark_regs.commit(groups)         one COMMIT per instance just after a slot
//       boundary; the shadows (MARK, class and SHAPE) are live from the next slot
//   env.mark_regs.commit_at(groups, live_slot)   the same, giving those slots
//   env.mark_regs.check_shadows(when)    every MARK register reads its shadow
//   env.mark_regs.check_marked(name)     CNT_MARKED of every output against the
//       model, read while no cell leaves
//   env.model.marks.flow_marked(row, port, dest, cls) and flow_unmarked(...),
//       flow_contention(...) and flow_backlog(...), with MARK_ANY for any value
//       (dest is the sub-port, or MC_AREA_INDEX for multicast)
//   env.model.marks.output_marked(port), output_unmarked(port)
//   env.model.marks.describe_flow(row, port, dest, cls) for the log
//
// The scoreboard checks the mark of every egress header against the model,
// and samples coverage.mark_cg on each one it checks with marking on. Write
// MARK after bring-up: the COMMIT of the register plan is not followed by the
// model.

class rdg_mark_regs;
  rdg_apb apb;
  rdg_ref_model model;

  function new(rdg_apb apb, rdg_ref_model model);
    this.apb = apb;
    this.model = model;
  endfunction

  task write(int port, logic [31:0] data, logic [3:0] strobe = 4'hF);
    apb.write(port / NUM_OUTPUTS, REG_MARK + 4 * (port % NUM_OUTPUTS), data, strobe);
    model.marks.write(port, data, strobe);
  endtask

  task set(int port, bit [NUM_CLASSES-1:0] class_mask, int contention, int uc_backlog, int mc_backlog);
    mark_cfg_t setting;
    setting.class_mask = class_mask;
    setting.contention = MARK_THRESHOLD_W'(contention);
    setting.uc_backlog = MARK_THRESHOLD_W'(uc_backlog);
    setting.mc_backlog = MARK_THRESHOLD_W'(mc_backlog);
    write(port, setting);
  endtask

  task set_all(bit [NUM_CLASSES-1:0] class_mask, int contention, int uc_backlog, int mc_backlog);
    for (int port = 0; port < NUM_PORTS; port++) set(port, class_mask, contention, uc_backlog, mc_backlog);
  endtask

  task commit(bit [NUM_GROUPS-1:0] groups = '1);
    int live_slot[NUM_GROUPS];
    commit_at(groups, live_slot);
  endtask

  // The write starts just after a phase 0 and ends in phase 2, so the
  // shadows are live from the next slot. Should a strobe out of phase put
  // the end of the access in phase 7 or in a waiting clock, it counts as
  // written after the boundary and the shadows move one slot later.
  // live_slot is -1 for an instance not committed.
  task commit_at(bit [NUM_GROUPS-1:0] groups, output int live_slot[NUM_GROUPS]);
    logic [31:0] data;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int start = current_slot;
      int written;
      live_slot[group] = -1;
      if (!groups[group]) continue;
      do @(posedge apb.vif.clk); while (current_slot == start);
      apply_write(group, written);
      live_slot[group] = written + 1;
      model.marks.commit_slot[group] = live_slot[group];
      model.shape.commit_slot[group] = live_slot[group];
      model.classes.commit_slot[group] = live_slot[group];
    end

    // COMMIT reads 0 from the boundary on, so once the live slot has begun
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (!groups[group]) continue;
      while (current_slot < live_slot[group]) @(posedge apb.vif.clk);
      apb.read(group, REG_COMMIT, data);
      if (data[0] !== 1'b0)
        tb_error($sformatf("instance %0d: COMMIT reads %h in slot %0d, live from slot %0d", group, data, current_slot,
                           live_slot[group]));
    end
  endtask

  // COMMIT, and the slot whose boundary it is written before
  task apply_write(int group, output int written);
    apb.write(group, REG_COMMIT, 32'h1);
    written = apb.end_slot;
    if (apb.end_phase == SLOT_CYCLES - 1 || apb.end_phase < 0) written++;
  endtask

  task check_shadows(string when);
    logic [31:0] data;
    for (int port = 0; port < NUM_PORTS; port++) begin
      apb.read(port / NUM_OUTPUTS, REG_MARK + 4 * (port % NUM_OUTPUTS), data);
      if (data !== 32'(model.marks.shadow[port]))
        tb_error($sformatf("instance %0d MARK[%0d] reads %h %s, expected %h", port / NUM_OUTPUTS, port % NUM_OUTPUTS,
                           data, when, model.marks.shadow[port]));
    end
  endtask

  task check_marked(string test_name);
    logic [31:0] data;
    int total = 0;
    int expected = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      apb.read(port / NUM_OUTPUTS, REG_CNT_MARKED + 4 * (port % NUM_OUTPUTS), data);
      total += data;
      expected += model.marks.cnt_marked[port];
      if (data !== 32'(model.marks.cnt_marked[port]))
        tb_error($sformatf("instance %0d CNT_MARKED[%0d] reads %0d, expected %0d", port / NUM_OUTPUTS,
                           port % NUM_OUTPUTS, data, model.marks.cnt_marked[port]));
    end
    tb_info($sformatf("%s: CNT_MARKED over all outputs %0d, model %0d; marks checked %0d, not checked %0d, wrong %0d",
                      test_name, total, expected, model.marks.checked, model.marks.unchecked, model.marks.wrong));
  endtask
endclass
