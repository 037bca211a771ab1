// Double error in the link memory of one queue bank, and its recovery drain

class rdg_bank_fence;
  rdg_env env;
  int port;
  int group;
  int output_number;
  int row;
  int bank;
  logic [31:0] bank_rows;
  logic [31:0] fences;

  function new(rdg_env env, int port, int row);
    this.env = env;
    this.port = port;
    this.row = row;
    group = port / NUM_OUTPUTS;
    output_number = port % NUM_OUTPUTS;
    bank = (row / BANK_ROWS) * NUM_OUTPUTS + output_number;
    bank_rows = 32'((1 << BANK_ROWS) - 1) << ((row / BANK_ROWS) * BANK_ROWS);
    fences = '0;
  endfunction

  // The next write of the bank comes with one more cell of the row, and the
  // egress of the output runs again. From here the model follows the bank's
  // crosspoints of the output loosely, because the slot of the fence is not
  // known outside.
  task inject(int cls, bit urgent);
    logic [31:0] request = '0;
    rdg_cell extra;
    env.model.sched_loose[port] = 1;
    for (int other = 0; other < NUM_INPUTS; other++)
      if (bank_rows[other])
        for (int subport = 0; subport < NUM_SUBPORTS; subport++)
          env.model.loose_until[other][port * NUM_SUBPORTS + subport] = 1 << 30;
    request[0] = 1'b1;
    request[2] = 1'b1;
    request[15:8] = 8'(bank);
    request[23:16] = 8'd2;
    env.apb.write(group, REG_ERR_INJECT, request);
    extra = env.ingress[row].make_unicast(port, 0, cls);
    extra.uncertain = 1;
    if (urgent) env.ingress[row].enqueue_urgent(extra);
    else env.ingress[row].enqueue(extra);
    env.wait_slots(30);
    env.cfg.drain_ppm[port][0] = 1000000;

    // only rows of the bank can be fenced
    for (int attempt = 0; attempt < 100 && !fences[row]; attempt++) begin
      env.wait_slots(5);
      env.apb.read(group, REG_FENCE + 8 * output_number, fences);
      if ((fences & ~bank_rows) != 0)
        tb_error($sformatf("FENCE[%0d] reads %h, only rows of bank %0d (%h) can be fenced", output_number, fences, bank,
                           bank_rows));
    end
    if (!fences[row])
      tb_error($sformatf("crosspoint (row %0d, output %0d) not fenced after a double error", row, output_number));
    for (int other = 0; other < NUM_INPUTS; other++)
      if (fenced(other)) begin
        env.model.fenced[env.model.xp_index(port, other)] = 1;
        env.model.fenced_count[port]++;
      end
    env.model.irq[group][4] = 1'b1;
    env.model.counter_min[group][CNT_RAM_DOUBLE] = 1;
    env.model.counter_max[group][CNT_RAM_DOUBLE] = 4;
  endtask

  function bit fenced(int other);
    return fences[other] && bank_rows[other];
  endfunction

  // The resync of the output reinitializes the fenced crosspoints, and the
  // model follows the bank exactly again. The cells lost there are counted
  // in a range, because the dequeue that found the error may have taken one
  // cell already.
  task recover(int timeout_slots, output int lost);
    int lost_before = env.model.counter[group][CNT_CELLS_LOST];
    logic [31:0] data;
    env.drain_request(group, DRAIN_RESYNC, port, 0);
    env.wait_drains_idle(timeout_slots);
    env.apb.read(group, REG_FENCE + 8 * output_number, data);
    if (data != 0) tb_error($sformatf("FENCE[%0d] reads %h after the recovery drain", output_number, data));
    lost = env.model.counter[group][CNT_CELLS_LOST] - lost_before;
    env.model.counter_min[group][CNT_CELLS_LOST] = lost > 0 ? env.model.counter[group][CNT_CELLS_LOST] - 1 : 0;
    env.model.counter_max[group][CNT_CELLS_LOST] = env.model.counter[group][CNT_CELLS_LOST];
    env.model.sched_loose[port] = 0;
    for (int other = 0; other < NUM_INPUTS; other++)
      for (int subport = 0; subport < NUM_SUBPORTS; subport++)
        env.model.loose_until[other][port * NUM_SUBPORTS + subport] = -1;
  endtask
endclass
