// Reference queues, locations and area counts of a set of crosspoints
package qm_ref_pkg;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::fail;

  typedef enum int {
    OUTCOME_NONE,
    OUTCOME_ENQUEUE,
    OUTCOME_VIOLATION,
    OUTCOME_FENCE_DROP
  } outcome_e;

  class qm_ref;
    int rows;
    int columns;
    port_mode_e mode[];
    int mc_area[];

    // Per crosspoint (row * columns + column)
    int unsigned cells[int][$];
    bit live[int][int];
    bit used[int][int];
    int occupancy[int][4];
    bit fenced[int];
    // Locations the fresh pointer has handed out since the crosspoint's pool was emptied
    int fresh_used[int];

    function new(int rows, int columns);
      this.rows = rows;
      this.columns = columns;
      mode = new[columns];
      mc_area = new[rows];
      reset();
    endfunction

    function void reset();
      cells.delete();
      live.delete();
      used.delete();
      occupancy.delete();
      fenced.delete();
      fresh_used.delete();
      for (int row = 0; row < rows; row++) begin
        for (int column = 0; column < columns; column++) begin
          int x;
          x = xp(row, column);
          fenced[x] = 1'b0;
          fresh_used[x] = 0;
          for (int area = 0; area < 4; area++) occupancy[x][area] = 0;
          for (int queue = 0; queue < XP_QUEUES; queue++) cells[x*XP_QUEUES+queue] = {};
        end
      end
    endfunction

    function int xp(int row, int column);
      return row * columns + column;
    endfunction

    // Unicast cells use area 0 and sub-port 0 in port mode
    function int area_of(int column, int subport);
      return (mode[column] == MODE_SUBPORT) ? subport : 0;
    endfunction

    function int size_of(int row, int column);
      int unicast;
      unicast = XP_DEPTH - mc_area[row];
      return (mode[column] == MODE_SUBPORT) ? unicast / 4 : unicast;
    endfunction

    function int queue_of(cell_type_e cell_type, int column, int subport, int cls);
      if (cell_type == CELL_MULTICAST) return UC_QUEUES + cls;
      return area_of(column, subport) * NUM_CLASSES + cls;
    endfunction

    function int length(int row, int column, int queue);
      return cells[xp(row, column)*XP_QUEUES+queue].size();
    endfunction

    function bit is_live(int row, int column, int addr);
      int x;
      x = xp(row, column);
      return live.exists(x) && live[x].exists(addr) && live[x][addr];
    endfunction

    // Multicast address of a row that no column holds
    function int free_mc_addr(int row);
      int candidates[$];
      for (int addr = 0; addr < mc_area[row]; addr++) begin
        bit used;
        used = 1'b0;
        for (int column = 0; column < columns; column++) used |= is_live(row, column, addr);
        if (!used) candidates.push_back(addr);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction

    // Unicast locations that were handed out once and are free again
    function int free_list_size(int row, int column);
      int x;
      int count;
      x = xp(row, column);
      count = 0;
      if (used.exists(x)) begin
        foreach (used[x][addr]) begin
          if (used[x][addr] && !is_live(row, column, addr)) count++;
        end
      end
      return count;
    endfunction

    // Unicast arrival outcome, before this slot's departures
    function outcome_e unicast_outcome(int row, int column, int subport);
      int x;
      x = xp(row, column);
      if (fenced[x]) return OUTCOME_FENCE_DROP;
      if (occupancy[x][area_of(column, subport)] >= size_of(row, column)) return OUTCOME_VIOLATION;
      return OUTCOME_ENQUEUE;
    endfunction

    function void enqueue(int row, int column, cell_type_e cell_type, int subport, int cls,
                          int addr);
      int x;
      x = xp(row, column);
      if (cell_type == CELL_UNICAST) begin
        if (addr < mc_area[row] || addr >= XP_DEPTH) begin
          fail($sformatf(
               "row %0d column %0d: unicast location %0d outside [%0d, %0d)",
               row,
               column,
               addr,
               mc_area[row],
               XP_DEPTH
               ));
        end
        occupancy[x][area_of(column, subport)]++;
        // The fresh pointer runs from the multicast area up to XP_DEPTH before the free list
        if (mc_area[row] + fresh_used[x] < XP_DEPTH) begin
          if (addr != mc_area[row] + fresh_used[x]) begin
            fail($sformatf(
                 "row %0d column %0d: unicast location %0d, fresh pointer at %0d",
                 row,
                 column,
                 addr,
                 mc_area[row] + fresh_used[x]
                 ));
          end
          fresh_used[x]++;
        end
      end
      if (is_live(row, column, addr)) begin
        fail($sformatf("row %0d column %0d: location %0d allocated while live", row, column, addr));
      end
      live[x][addr] = 1'b1;
      if (cell_type == CELL_UNICAST) used[x][addr] = 1'b1;
      cells[x*XP_QUEUES+queue_of(cell_type, column, subport, cls)].push_back(addr);
    endfunction

    // The head leaves the queue at the decision and stays live until its slot ends
    function int dequeue(int row, int column, int queue);
      return cells[xp(row, column)*XP_QUEUES+queue].pop_front();
    endfunction

    // Cells of a crosspoint, all of them dropped by a reinit
    function int reinit(int row, int column);
      int x;
      int lost;
      x = xp(row, column);
      lost = 0;
      for (int queue = 0; queue < XP_QUEUES; queue++) begin
        lost += cells[x*XP_QUEUES+queue].size();
        cells[x*XP_QUEUES+queue] = {};
      end
      live.delete(x);
      used.delete(x);
      for (int area = 0; area < 4; area++) occupancy[x][area] = 0;
      fenced[x] = 1'b0;
      fresh_used[x] = 0;
      return lost;
    endfunction

    // A direct change of the multicast area of an empty row moves its fresh pointers
    function void move_area(int row, int area);
      mc_area[row] = area;
      for (int column = 0; column < columns; column++) begin
        int x;
        x = xp(row, column);
        if (used.exists(
                x
            ) && used[x].size() > 0 ||
                occupancy[x][0] + occupancy[x][1] + occupancy[x][2] + occupancy[x][3] != 0) begin
          fail($sformatf("row %0d: multicast area moved while column %0d holds cells", row, column
               ));
        end
        fresh_used[x] = 0;
      end
    endfunction

    function int row_cells(int row);
      int total;
      total = 0;
      for (int column = 0; column < columns; column++) begin
        for (int queue = 0; queue < XP_QUEUES; queue++) total += length(row, column, queue);
      end
      return total;
    endfunction

    function void free_cell(int row, int column, int queue, int addr);
      int x;
      x = xp(row, column);
      live[x][addr] = 1'b0;
      if (queue < UC_QUEUES) occupancy[x][queue/NUM_CLASSES]--;
    endfunction
  endclass

endpackage
