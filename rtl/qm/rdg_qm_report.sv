// Memory error events of one queue bank: failing rows and words, and their reports

`include "rdg_assert.svh"

module rdg_qm_report
  import rdg_pkg::*;
#(
    parameter int unsigned BANK_GROUP   = 0,
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           active_i,
    input  logic       [        BANK_ROWS-1:0]             fence_i,
    input  logic                                           enq_ptr_bad_i,
    input  logic       [       BANK_ROW_W-1:0]             enq_row_i,
    input  logic       [          QUEUE_W-1:0]             enq_queue_i,
    input  logic                                           deq_ptr_bad_i,
    input  logic                                           deq_link_bad_i,
    input  logic       [       BANK_ROW_W-1:0]             dec_row_i,
    input  logic       [          QUEUE_W-1:0]             dec_queue_i,
    input  logic       [           ADDR_W-1:0]             deq_head_i,
    input  logic       [        BANK_ROWS-1:0]             prefetch_bad_i,
    input  logic       [        BANK_ROWS-1:0][ADDR_W-1:0] free_head_i,
    input  logic                                           ptr_scrub_data_i,
    input  logic       [$clog2(XP_QUEUES)-1:0]             ptr_scrub_addr_i,
    input  logic       [        BANK_ROWS-1:0]             ptr_double_i,
    input  logic                                           link_scrub_data_i,
    input  logic       [           ADDR_W-1:0]             link_scrub_addr_i,
    input  logic       [        BANK_ROWS-1:0]             link_double_i,
    input  logic       [                  3:0]             single_found_i,
    output logic       [        BANK_ROWS-1:0]             ptr_bad_o,
    output logic       [        BANK_ROWS-1:0]             link_bad_o,
    output logic                                           ram_single_o,
    output ram_error_t                                     ram_double_o
);

  logic [BANK_ROWS-1:0] ptr_bad;
  logic [BANK_ROWS-1:0] link_bad;
  logic [ADDR_W:0] ptr_word;
  logic [ADDR_W:0] link_word;
  logic [2:0] single_events;

  // Failing rows and words of this clock; a scrubber read names every failing row
  always_comb begin
    ptr_bad   = '0;
    link_bad  = '0;
    ptr_word  = '0;
    link_word = '0;

    if (enq_ptr_bad_i) begin
      ptr_bad[enq_row_i] = 1'b1;
      ptr_word = (ADDR_W + 1)'(enq_queue_i);
    end
    if (deq_ptr_bad_i) begin
      ptr_bad[dec_row_i] = 1'b1;
      ptr_word = (ADDR_W + 1)'(dec_queue_i);
    end
    if (ptr_scrub_data_i) begin
      ptr_bad  = ptr_double_i;
      ptr_word = (ADDR_W + 1)'(ptr_scrub_addr_i);
    end

    for (int row = 0; row < BANK_ROWS; row++) begin
      if (prefetch_bad_i[row]) begin
        link_bad[row] = 1'b1;
        link_word = (ADDR_W + 1)'(free_head_i[row]);
      end
    end
    if (deq_link_bad_i) begin
      link_bad[dec_row_i] = 1'b1;
      link_word = (ADDR_W + 1)'(deq_head_i);
    end
    if (link_scrub_data_i) begin
      link_bad  = link_double_i;
      link_word = (ADDR_W + 1)'(link_scrub_addr_i);
    end

    single_events = '0;
    for (int index = 0; index < 4; index++) begin
      single_events = single_events + 3'(single_found_i[index]);
    end
  end

  assign ptr_bad_o  = ptr_bad;
  assign link_bad_o = link_bad;

  ram_error_t ptr_report;
  ram_error_t link_report;
  ram_error_t pending_q, pending_d;
  ram_error_t double_q, double_d;
  logic [BANK_ROWS-1:0] ptr_new;
  logic [BANK_ROWS-1:0] link_new;
  logic [2:0] single_backlog_q, single_backlog_d;
  logic single_q;

  // Only the first double error of a crosspoint is reported
  assign ptr_new  = ptr_bad & ~fence_i;
  assign link_new = link_bad & ~fence_i & ~ptr_new;

  // Lowest new row of each memory
  always_comb begin
    ptr_report  = '0;
    link_report = '0;
    for (int row = BANK_ROWS - 1; row >= 0; row--) begin
      if (ptr_new[row]) begin
        ptr_report.valid = active_i;
        ptr_report.pointer_ram = 1'b1;
        ptr_report.row = INPUT_W'(BANK_GROUP * BANK_ROWS + row);
        ptr_report.output_index = OUTPUT_W'(OUTPUT_INDEX);
        ptr_report.word = ptr_word;
      end
      if (link_new[row]) begin
        link_report.valid = active_i;
        link_report.pointer_ram = 1'b0;
        link_report.row = INPUT_W'(BANK_GROUP * BANK_ROWS + row);
        link_report.output_index = OUTPUT_W'(OUTPUT_INDEX);
        link_report.word = link_word;
      end
    end

    // Both memories can report in one clock, so the second waits a clock
    double_d  = '0;
    pending_d = pending_q;
    if (pending_q.valid) begin
      double_d  = pending_q;
      pending_d = ptr_report.valid ? ptr_report : link_report;
    end else if (ptr_report.valid) begin
      double_d  = ptr_report;
      pending_d = link_report;
    end else begin
      double_d = link_report;
    end
  end

  // Single errors, one pulse per clock from a small backlog
  always_comb begin
    single_backlog_d = single_backlog_q + 3'(single_events);
    if (single_backlog_d != '0) begin
      single_backlog_d = single_backlog_d - 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      double_q <= '0;
      single_backlog_q <= '0;
      single_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
      double_q <= double_d;
      single_backlog_q <= single_backlog_d;
      single_q <= (single_backlog_q + 3'(single_events)) != '0;
    end
  end

  assign ram_single_o = single_q;
  assign ram_double_o = double_q;

  `RDG_ASSERT(a_pending_not_lost, pending_q.valid && ptr_report.valid |-> !link_report.valid,
              clk_i, rst_ni)
  `RDG_ASSERT(a_single_backlog, single_backlog_q < 3'd6, clk_i, rst_ni)
  `RDG_COVER(c_report_waits, pending_q.valid, clk_i, rst_ni)

endmodule
