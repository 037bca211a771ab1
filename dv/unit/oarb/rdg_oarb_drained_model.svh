// Drained bit of the plane switch-over against the queue model, included after the arbiter

  // Plane switch-over
  // The header receiver's all_left is drawn anew at the end of every aligned phase 6. The
  // model takes the column from the queue model and the fences at the phase 0 sample, and the
  // drained bit at the end of phase 7.
  int unsigned all_left_percent = 50;
  bit          model_drained;
  bit          sample_busy;
  bit          sample_fenced_cells;
  bit          slot_decided;
  int unsigned drained_slots = 0;
  int unsigned drained_blocked = 0;
  int unsigned drained_fenced = 0;
  int unsigned busy_held = 0;
  int unsigned busy_decided = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_drained = 1'b1;
      sample_busy = 1'b0;
      sample_fenced_cells = 1'b0;
      slot_decided = 1'b0;
      all_left <= 1'b0;
    end else begin
      if (drained !== model_drained) begin
        fail($sformatf("drained %b, model %b", drained, model_drained));
      end
      if (aligned && phase_index == 0) begin
        sample_busy = 1'b0;
        sample_fenced_cells = 1'b0;
        slot_decided = 1'b0;
        for (int row = 0; row < NUM_INPUTS; row++) begin
          for (int queue = 0; queue < XP_QUEUES; queue++) begin
            if (queue_count[row][queue] != 0 && fence[row] !== 1'b1) sample_busy = 1'b1;
            if (queue_count[row][queue] != 0 && fence[row] === 1'b1) sample_fenced_cells = 1'b1;
          end
        end
      end
      if (aligned && phase_index == PH_DECISION && decision.valid === 1'b1) slot_decided = 1'b1;
      if (aligned && phase_index == 6) all_left <= $urandom_range(99) < all_left_percent;
      if (aligned && phase_index == SLOT_CYCLES - 1) begin
        model_drained = all_left && !sample_busy;
        drained_slots += model_drained;
        drained_blocked += !all_left && !sample_busy;
        drained_fenced += model_drained && sample_fenced_cells;
        busy_held += sample_busy && !slot_decided;
        busy_decided += sample_busy && slot_decided;
        if (slot_decided && !sample_busy) fail("decision in a slot whose column was empty");
      end
    end
  end

  function automatic void report_drained();
    $display("drained: %0d slots, %0d empty but not left, %0d with fenced cells only,",
             drained_slots, drained_blocked, drained_fenced);
    $display("  busy: %0d slots held back, %0d decided", busy_held, busy_decided);
  endfunction

  // Drained rule as the proof states it, with all_left standing for the left bits of enabled
  // inputs
  logic [NUM_INPUTS-1:0] left_bits;

  assign left_bits = {NUM_INPUTS{all_left}};

  rdg_oarb_drained_props u_drained_props (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phase_i       (phase),
      .aligned_i     (aligned),
      .nonempty_i    (nonempty),
      .fence_i       (fence),
      .input_enable_i('1),
      .left_i        (left_bits),
      .drained_i     (drained)
  );
