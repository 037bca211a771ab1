// Recall picker and look timer testbench (+slots=N, +stretch, +take=PERCENT)
//
// Marks change only at the end of phase 7, as the banks change them, and the clears of the
// phase 7 clock are a random part of the set marks. Outside that clock the clear inputs
// carry junk, which the picker must ignore. The model searches the flat domain order from
// its own pointer in every slot, so every offer and every slot without one is checked.

`timescale 1ns / 1ps

module tb_qm_recall;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::fail;
  import rdg_unit_check_pkg::phase_onehot;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned NumDomains = NUM_OUTPUTS * NUM_INPUTS * NUM_SUBPORTS;
  localparam int unsigned WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [  SLOT_CYCLES-1:0]                                  phase;
  logic                                                      aligned;
  logic [RECALL_IDLE_W-1:0]                                  recall_idle;
  logic                                                      recall_idle_write;
  logic [  NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] mark;
  logic [  NUM_OUTPUTS-1:0][NUM_INPUTS-1:0][NUM_SUBPORTS-1:0] clear;
  logic                                                      recall_taken;
  logic                                                      look;
  recall_t                                                   recall;

  rdg_qm_recall u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .phase_i            (phase),
      .aligned_i          (aligned),
      .recall_idle_i      (recall_idle),
      .recall_idle_write_i(recall_idle_write),
      .mark_i             (mark),
      .clear_i            (clear),
      .recall_taken_i     (recall_taken),
      .look_o             (look),
      .recall_o           (recall)
  );

  // Model state
  bit          marks       [NumDomains];
  int unsigned pointer;
  int          candidate;
  bit          offer_valid;
  int unsigned offer_index;
  int unsigned look_count;
  int unsigned idle_value;

  // Stimulus settings
  bit          stretch;
  int          slots_wanted;
  int unsigned take_percent;
  int unsigned density;
  int unsigned unaligned_slots;

  // Counts
  int          slot_count;
  int          offers;
  int          taken;
  int          dropped;
  int          wrapped;
  int          own_block_low;
  int          empty_slots;
  int          looks;
  int          writes;
  int          waiting_clocks;

  function automatic int unsigned domain_index(recall_t item);
    return (int'(item.output_index) * NUM_INPUTS + int'(item.row)) * NUM_SUBPORTS
         + int'(item.subport);
  endfunction

  function automatic int first_marked(int unsigned from);
    for (int unsigned step = 0; step < NumDomains; step++) begin
      int unsigned index;
      index = (from + step) % NumDomains;
      if (marks[index]) return int'(index);
    end
    return -1;
  endfunction

  // New marks: few, many or clustered around the pointer, as the density of the stretch of
  // slots says
  task automatic new_marks(output bit set[NumDomains]);
    for (int unsigned index = 0; index < NumDomains; index++) set[index] = 1'b0;
    case (density)
      0: if ($urandom_range(99) < 30) set[$urandom_range(NumDomains - 1)] = 1'b1;
      1: repeat (NumDomains / 64 + 1) set[$urandom_range(NumDomains - 1)] = 1'b1;
      2: repeat (NumDomains / 8) set[$urandom_range(NumDomains - 1)] = 1'b1;
      default: begin
        repeat ($urandom_range(3)) begin
          int offset;
          offset = $urandom_range(40) - 20;
          set[(pointer + NumDomains + offset) % NumDomains] = 1'b1;
        end
      end
    endcase
  endtask

  // Clears of a phase 7 clock: some of the set marks, often the candidate itself
  task automatic new_clears(output bit gone[NumDomains]);
    int unsigned percent;
    percent = (density == 2) ? 20 : 5;
    for (int unsigned index = 0; index < NumDomains; index++) begin
      gone[index] = marks[index] && $urandom_range(99) < percent;
    end
    if (candidate >= 0 && $urandom_range(99) < 25) gone[candidate] = 1'b1;
  endtask

  function automatic logic [NumDomains-1:0] pack(bit bits[NumDomains]);
    logic [NumDomains-1:0] result;
    for (int unsigned index = 0; index < NumDomains; index++) result[index] = bits[index];
    return result;
  endfunction

  // Outputs of one clock, seen in its middle
  task automatic check_clock(int phase_now, bit aligned_now);
    bit expect_look;
    expect_look = phase_now == SLOT_CYCLES - 1 && aligned_now && idle_value != 0
               && look_count + 1 >= idle_value;
    if (look !== expect_look) begin
      fail($sformatf("slot %0d phase %0d: look is %b, expected %b (count %0d, RECALL_IDLE %0d)",
                     slot_count, phase_now, look, expect_look, look_count, idle_value));
    end
    if (expect_look) looks++;

    if (phase_now == 0 && offer_valid) begin
      if (recall.valid !== 1'b1 || domain_index(recall) != offer_index) begin
        fail($sformatf("slot %0d: offer valid %b of domain %0d, expected domain %0d", slot_count,
                       recall.valid, domain_index(recall), offer_index));
      end
    end else if (recall.valid !== 1'b0) begin
      fail($sformatf("slot %0d phase %0d: offer of domain %0d, expected none", slot_count,
                     phase_now, domain_index(recall)));
    end
  endtask

  initial begin
    bit          set        [NumDomains];
    bit          gone       [NumDomains];
    int          phase_now;
    int          wait_left;
    int unsigned cycle;
    bit          take_now;
    bit          write_now;
    int unsigned write_value;

    if (!$value$plusargs("slots=%d", slots_wanted)) slots_wanted = 2000;
    if (!$value$plusargs("take=%d", take_percent)) take_percent = 70;
    stretch = $test$plusargs("stretch");
    $display("recall picker: %0d domains, %0d slots, take %0d%%, stretch %0b", NumDomains,
             slots_wanted, take_percent, stretch);

    for (int unsigned index = 0; index < NumDomains; index++) marks[index] = 1'b0;
    pointer = 0;
    candidate = -1;
    offer_valid = 1'b0;
    offer_index = 0;
    look_count = 0;
    idle_value = 0;
    density = 0;
    unaligned_slots = 3 + $urandom_range(4);
    {slot_count, offers, taken, dropped, wrapped, own_block_low, empty_slots} = '0;
    {looks, writes, waiting_clocks} = '0;

    phase = '0;
    aligned = 1'b0;
    recall_idle = '0;
    recall_idle_write = 1'b0;
    mark = '0;
    clear = '0;
    recall_taken = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    phase_now = 0;
    phase <= phase_onehot(0);
    wait_left = 0;
    cycle = 0;

    while (slot_count < slots_wanted) begin
      bit aligned_now;
      aligned_now = slot_count >= int'(unaligned_slots);

      // Inputs of this clock
      take_now = phase_now == 0 && offer_valid && $urandom_range(99) < take_percent;
      write_now = $urandom_range(999) < 3;
      if (write_now) begin
        case ($urandom_range(9))
          0: write_value = 0;
          1: write_value = $urandom_range(40, 1);
          2: write_value = $urandom_range(65535);
          default: write_value = $urandom_range(4, 1);
        endcase
      end
      if (phase_now == SLOT_CYCLES - 1) begin
        new_clears(gone);
        clear <= pack(gone);
      end else begin
        clear <= {NumDomains{$urandom()}} ^ ({NumDomains{$urandom()}} << 7);
      end
      recall_taken <= take_now;
      recall_idle_write <= write_now;
      aligned <= aligned_now;
      @(negedge clk);
      check_clock(phase_now, aligned_now);

      // Model at the end of the clock
      if (take_now) begin
        taken++;
        pointer = (offer_index + 1) % NumDomains;
      end
      if (phase_now == 1) begin
        candidate = first_marked(pointer);
        if (candidate >= 0 && candidate < int'(pointer)) wrapped++;
        if (candidate >= 0 && candidate < int'(pointer) && candidate / 16 == int'(pointer) / 16) begin
          own_block_low++;
        end
      end
      if (phase_now == SLOT_CYCLES - 1) begin
        bit look_now;
        look_now = aligned_now && idle_value != 0 && look_count + 1 >= idle_value;
        offer_valid = aligned_now && candidate >= 0 && !gone[candidate] && idle_value != 0;
        offer_index = (candidate >= 0) ? candidate : 0;
        if (offer_valid) offers++;
        else if (candidate >= 0) dropped++;
        else empty_slots++;
        if (look_now) look_count = 0;
        else if (aligned_now) look_count++;
        new_marks(set);
        for (int unsigned index = 0; index < NumDomains; index++) begin
          marks[index] = (marks[index] && !gone[index]) || set[index];
        end
        slot_count++;
        if (slot_count % 60 == 0) density = $urandom_range(3);
      end
      if (write_now) begin
        look_count = 0;
        idle_value = write_value;
        writes++;
      end

      // Next clock, a waiting one after phase 7 now and then
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) begin
        fail("watchdog");
        break;
      end
      if (phase_now == SLOT_CYCLES - 1) begin
        mark <= pack(marks);
        if (stretch && $urandom_range(99) < 40) wait_left = $urandom_range(7, 1);
      end
      recall_idle <= RECALL_IDLE_W'(write_now ? write_value : idle_value);
      if (wait_left > 0) begin
        wait_left--;
        waiting_clocks++;
        phase_now = -1;
        phase <= '0;
      end else begin
        phase_now = (phase_now + 1 + SLOT_CYCLES) % SLOT_CYCLES;
        if (phase_now < 0) phase_now = 0;
        phase <= phase_onehot(phase_now);
      end
    end

    $display("slots %0d: offers %0d, taken %0d, dropped by a clear %0d, without a mark %0d",
             slot_count, offers, taken, dropped, empty_slots);
    $display("candidates below the pointer %0d, of them in the pointer's own bank %0d", wrapped,
             own_block_low);
    $display("looks %0d, RECALL_IDLE writes %0d, waiting clocks %0d", looks, writes,
             waiting_clocks);
    if (offers == 0 || taken == 0 || dropped == 0 || empty_slots == 0 || wrapped == 0
        || own_block_low == 0 || looks == 0 || writes == 0 || (stretch && waiting_clocks == 0)) begin
      fail("a case of the picker or the look timer was not seen");
    end
    report_result();
    $finish;
  end

endmodule
