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

  // Sharing reference of the rows of one column, from the rules of Dynamic sharing: the
  // allocations, flags and recall bits of every unicast domain
  class share_ref;
    int rows;

    // Settings of the column
    port_mode_e mode;
    bit enable;
    int guarantee_field;
    int shift;
    int limit;
    int unicast[];

    int alloc[][4];
    bit granted[][4];
    bit arrival[][4];
    bit mark[][4];
    bit pending[];

    // What the last slot did
    int loans;
    int takes;
    int grants;
    int applies;
    int applies_with_loans;
    int marks_set;
    int marks_cleared;
    int marks_met;

    function new(int rows);
      this.rows = rows;
      unicast = new[rows];
      alloc = new[rows];
      granted = new[rows];
      arrival = new[rows];
      mark = new[rows];
      pending = new[rows];
      mode = MODE_PORT;
      enable = 0;
      guarantee_field = 1;
      shift = 0;
      limit = 1;
      reset();
    endfunction

    // After reset every allocation is 1 and the bits are clear. The bank's copies of the
    // settings start from zero, so every row applies at its first slot.
    function void reset();
      for (int row = 0; row < rows; row++) begin
        for (int sub = 0; sub < 4; sub++) begin
          alloc[row][sub] = 1;
          granted[row][sub] = 0;
          arrival[row][sub] = 0;
          mark[row][sub] = 0;
        end
        pending[row] = 1;
      end
    endfunction

    function bit sharing();
      return mode == MODE_SUBPORT && enable;
    endfunction

    // G: the field (0 reads as 1), at most floor(U / 4) and the limit
    function int guarantee(int row);
      int value;
      value = (guarantee_field == 0) ? 1 : guarantee_field;
      if (unicast[row] / 4 < value) value = unicast[row] / 4;
      if (limit < value) value = limit;
      return value;
    endfunction

    function int pool(int row);
      return unicast[row] - alloc[row][0] - alloc[row][1] - alloc[row][2] - alloc[row][3];
    endfunction

    function int threshold(int row);
      return guarantee(row) + pool(row) * (1 << shift);
    endfunction

    function bit lend(int row, int sub);
      if (!sharing()) return 0;
      return alloc[row][sub] < threshold(row) && alloc[row][sub] < limit && pool(row) >= 1;
    endfunction

    function bit take(int row, int sub);
      if (!sharing()) return 0;
      return alloc[row][sub] > threshold(row) && alloc[row][sub] > guarantee(row);
    endfunction

    // Domain of an arrival or a departure: sub-port s, or 0 in port mode
    function int domain_of(int subport);
      return (mode == MODE_SUBPORT) ? subport : 0;
    endfunction

    // An arrival to a sharing crosspoint is refused at its allocation
    function bit full(int row, int sub, int count);
      return sharing() && count >= alloc[row][sub];
    endfunction

    function bit loans_out(int row);
      for (int sub = 0; sub < 4; sub++) if (alloc[row][sub] > guarantee(row)) return 1;
      return 0;
    endfunction

    // End of a slot. count_before[row][s] is the area count before the slot's arrivals and
    // departure, count_after[row][s] the count at the end of the slot. revoked and granted_now
    // name the domains of the slot's control record, arrived those with an accepted arrival.
    // Returns the marks that the slot clears. A grant or apply that meets a standing mark
    // breaks the protocol of Dynamic sharing and counts in marks_met.
    function void end_slot(bit reinit[], int count_before[][4], int count_after[][4],
                           bit revoked[][4], bit granted_now[][4], bit arrived[][4],
                           bit depart, int depart_row, int depart_sub, bit depart_lend,
                           bit depart_take, bit look, output bit cleared[][4]);
      cleared = new[rows];
      loans = 0;
      takes = 0;
      grants = 0;
      applies = 0;
      applies_with_loans = 0;
      marks_set = 0;
      marks_cleared = 0;
      marks_met = 0;
      for (int row = 0; row < rows; row++) begin
        bit apply;
        apply = reinit[row] || pending[row];
        pending[row] = 0;
        if (apply) begin
          applies++;
          if (loans_out(row)) applies_with_loans++;
        end
        for (int sub = 0; sub < 4; sub++) begin
          bit here;
          bit clear;
          bit idle;
          here = depart && depart_row == row && depart_sub == sub;
          if (apply) begin
            alloc[row][sub] = guarantee(row);
          end else if (sharing() && granted_now[row][sub]) begin
            int remaining;
            remaining = count_before[row][sub] - (here ? 1 : 0);
            alloc[row][sub] = (remaining > guarantee(row)) ? remaining : guarantee(row);
            grants++;
          end else if (sharing() && here && depart_lend) begin
            alloc[row][sub]++;
            loans++;
          end else if (sharing() && here && depart_take) begin
            alloc[row][sub]--;
            takes++;
          end

          if (revoked[row][sub]) granted[row][sub] = 0;
          if (granted_now[row][sub]) granted[row][sub] = 1;

          if (mark[row][sub] && (granted_now[row][sub] || apply)) marks_met++;
          clear = revoked[row][sub] || arrived[row][sub];
          cleared[row][sub] = mark[row][sub] && clear;
          if (cleared[row][sub]) marks_cleared++;
          if (clear) mark[row][sub] = 0;
          if (arrived[row][sub]) arrival[row][sub] = 1;
          idle = sharing() && granted[row][sub] && alloc[row][sub] > guarantee(row)
              && count_after[row][sub] == 0 && !arrival[row][sub];
          if (look && idle) begin
            if (!mark[row][sub]) marks_set++;
            mark[row][sub] = 1;
          end
          if (look) arrival[row][sub] = 0;
        end
      end
    endfunction
  endclass

endpackage
