// Data slices: one payload tag per (instance, row, output, address)

class rdg_data_slice_model;
  int unsigned tag[int];
  int unsigned stores;
  int unsigned retrieves;

  function int key(int group, int row, int output_index, int addr);
    return ((group * NUM_INPUTS + row) * NUM_OUTPUTS + output_index) * XP_DEPTH + addr;
  endfunction

  function void store(int group, int row, logic [NUM_OUTPUTS-1:0] fanout, int addr, int unsigned cell_id);
    stores++;
    for (int output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin
      if (!fanout[output_index]) continue;
      if (tag.exists(key(group, row, output_index, addr)))
        tb_error($sformatf("data slice: store to live location (instance %0d, row %0d, output %0d, address %0d) holding item %0d",
                           group, row, output_index, addr, tag[key(group, row, output_index, addr)]));
      tag[key(group, row, output_index, addr)] = cell_id;
    end
  endfunction

  // Returns the tag, or 0 for an empty location
  function int unsigned retrieve(int group, int row, int output_index, int addr);
    int location = key(group, row, output_index, addr);
    int unsigned cell_id;
    retrieves++;
    if (!tag.exists(location)) begin
      tb_error($sformatf("data slice: retrieve of empty location (instance %0d, row %0d, output %0d, address %0d)",
                         group, row, output_index, addr));
      return 0;
    end
    cell_id = tag[location];
    tag.delete(location);
    return cell_id;
  endfunction

  // A flushed cell gives no retrieve command, and its location may be
  // stored again
  function void discard(int group, int row, int output_index, int addr);
    int location = key(group, row, output_index, addr);
    if (!tag.exists(location))
      tb_error($sformatf("data slice: flushed cell at empty location (instance %0d, row %0d, output %0d, address %0d)",
                         group, row, output_index, addr));
    tag.delete(location);
  endfunction

  // Live locations of one crosspoint; a reinitialized crosspoint takes its
  // fenced cells with it
  function int live_in(int group, int row, int output_index);
    int count = 0;
    for (int addr = 0; addr < XP_DEPTH; addr++) if (tag.exists(key(group, row, output_index, addr))) count++;
    return count;
  endfunction

  function void clear_crosspoint(int group, int row, int output_index);
    for (int addr = 0; addr < XP_DEPTH; addr++) tag.delete(key(group, row, output_index, addr));
  endfunction

  // The data slices do not see a reset of the core, so the test clears them
  function void clear_group(int group);
    int locations[$];
    foreach (tag[location]) if (location / (NUM_INPUTS * NUM_OUTPUTS * XP_DEPTH) == group) locations.push_back(location);
    foreach (locations[position]) tag.delete(locations[position]);
  endfunction

  function int live();
    return tag.num();
  endfunction
endclass
