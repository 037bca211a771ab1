# The mutant holds free_valid_q through reset. Yosys reads that as an async load of the
# register's own output, a loop, so it is written here as the same register without a
# reset that loads only while reset is released.
import sys
path = sys.argv[1]
text = open(path).read()
old = """  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= free_valid_q;
      free_addr_q  <= '0;
    end else if (scan_i) begin
      free_valid_q <= found && COUNT_W'(found_addr) < mc_area_i;
      free_addr_q  <= found_addr;
    end
  end
"""
new = """  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_addr_q  <= '0;
    end else if (scan_i) begin
      free_addr_q  <= found_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && scan_i) begin
      free_valid_q <= found && COUNT_W'(found_addr) < mc_area_i;
    end
  end
"""
assert old in text, "mutant block not found"
open(path, "w").write(text.replace(old, new, 1))
