// Shaping registers of the four instances, kept in step with the model

typedef class rdg_mark_regs;

class rdg_shape_regs;
  rdg_apb apb;
  rdg_ref_model model;
  rdg_mark_regs committer;

  function new(rdg_apb apb, rdg_ref_model model, rdg_mark_regs committer);
    this.apb = apb;
    this.model = model;
    this.committer = committer;
  endfunction

  function int offset(int port, int bucket);
    return REG_SHAPE + 32 * (port % NUM_OUTPUTS) + 4 * bucket;
  endfunction

  // SHAPE[o][b] of a global port, written to its shadow
  task write(int port, int bucket, logic [31:0] data, logic [3:0] strobe = 4'hF);
    apb.write(port / NUM_OUTPUTS, offset(port, bucket), data, strobe);
    model.shape.write(port, bucket, data, strobe);
  endtask

  task set(int port, int bucket, bit enable, int rate, int depth);
    write(port, bucket, shape_word(enable, rate, depth));
  endtask

  task disable_all();
    for (int port = 0; port < NUM_PORTS; port++)
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++)
        if (model.shape.shadow[port][bucket][20]) write(port, bucket, '0, 4'b0100);
  endtask

  // One COMMIT per instance, which moves the class and marking shadows too
  task commit(bit [NUM_GROUPS-1:0] groups = '1);
    int live_slot[NUM_GROUPS];
    committer.commit_at(groups, live_slot);
  endtask

  // Every SHAPE register reads its shadow
  task check_shadows(string when);
    logic [31:0] data;
    for (int port = 0; port < NUM_PORTS; port++)
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        apb.read(port / NUM_OUTPUTS, offset(port, bucket), data);
        if (data !== model.shape.shadow[port][bucket])
          tb_error($sformatf("instance %0d SHAPE[%0d][%0d] reads %h %s, expected %h", port / NUM_OUTPUTS,
                             port % NUM_OUTPUTS, bucket, data, when, model.shape.shadow[port][bucket]));
      end
  endtask

  // CNT_SHAPED of every output against the model, read while the outputs
  // hold no cells, so that no count moves
  task check_shaped(string test_name);
    logic [31:0] data;
    int total = 0;
    int expected = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      apb.read(port / NUM_OUTPUTS, REG_CNT_SHAPED + 4 * (port % NUM_OUTPUTS), data);
      total += data;
      expected += model.shape.shaped[port];
      if (data !== 32'(model.shape.shaped[port]))
        tb_error($sformatf("instance %0d CNT_SHAPED[%0d] reads %0d, expected %0d", port / NUM_OUTPUTS,
                           port % NUM_OUTPUTS, data, model.shape.shaped[port]));
    end
    tb_info($sformatf("%s: CNT_SHAPED over all outputs %0d, model %0d", test_name, total, expected));
  endtask
endclass
