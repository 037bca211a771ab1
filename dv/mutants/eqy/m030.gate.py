# The mutant holds deq_ptr_single_q through reset. Yosys reads that as an async load of the
# register's own output, a loop, so it is written here as the same register without a
# reset that loads only while reset is released.
import sys
path = sys.argv[1]
text = open(path).read()
steps = [
    ("      deq_ptr_single_q <= deq_ptr_single_q;\n", ""),
    ("        deq_ptr_single_q <= ptr_single[dec_row_q];\n", ""),
    ("  assign dequeue_o = dequeue_q;\n",
     "  always_ff @(posedge clk_i) begin\n"
     "    if (rst_ni && phase_i[5]) begin\n"
     "      deq_ptr_single_q <= ptr_single[dec_row_q];\n"
     "    end\n"
     "  end\n\n"
     "  assign dequeue_o = dequeue_q;\n"),
]
for old, new in steps:
    assert text.count(old) == 1, "mutant line not found once: " + old.strip()
    text = text.replace(old, new, 1)
open(path, "w").write(text)
