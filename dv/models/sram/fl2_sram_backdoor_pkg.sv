// Back door into the RAM wrappers for the testbench
//
// Macro models keep their contents here, and flop arrays keep a mirror here that the
// wrapper updates on every write. A wrapper is named by its own hierarchical path (for
// example "fl2_tb.u_dut.gen_bank[0].u_bank.u_array_ctrl.u_tag_ram") and rows come back
// LSB aligned with padding bits cut off. Everything registers from initial blocks, so
// the testbench calls these functions after time zero and between clock edges.
package fl2_sram_backdoor_pkg;

  localparam int unsigned BD_ROW_W = 1024;
  localparam int unsigned BD_MACRO_W = 64;

  typedef logic [BD_ROW_W-1:0] bd_row_t;
  typedef logic [BD_MACRO_W-1:0] bd_word_t;

  typedef struct {
    int unsigned depth;
    int unsigned width;
    int unsigned base;
  } bd_storage_t;

  typedef struct {
    int unsigned id;
    int unsigned row;
    bd_row_t value;
  } bd_poke_t;

  typedef struct {
    string path;
    int unsigned row;
  } bd_written_t;

  /* verilator lint_off DECLFILENAME */
  class bd_wrapper;
    string path;
    bit described;
    int unsigned depth;
    int unsigned width;
    bit has_flops;
    int unsigned flop_id;
    int unsigned column_ids[int unsigned];
    bit watched;

    function new(string scope);
      path = scope;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  bd_wrapper wrappers[string];

  bd_storage_t macros[$];
  bd_word_t macro_words[$];
  bd_wrapper macro_owners[$];
  bd_storage_t flops[$];
  bd_row_t flop_rows[$];

  // Flop arrays watch this count and take their pokes from the queue
  int unsigned bd_poke_count;
  bd_poke_t pokes[$];

  // Rows written to watched wrappers, by the design through a macro port or by the
  // testbench. A row spread over several macros is listed once per macro.
  bd_written_t bd_written[$];

  // Path helpers
  function automatic int find_text(string text, string pattern);
    for (int start = 0; start + pattern.len() <= text.len(); start++) begin
      if (text.substr(start, start + pattern.len() - 1) == pattern) return start;
    end
    return -1;
  endfunction

  function automatic string parent_scope(string path);
    for (int index = path.len() - 1; index > 0; index--) begin
      if (path[index] == ".") return path.substr(0, index - 1);
    end
    return path;
  endfunction

  function automatic bd_wrapper wrapper_entry(string path);
    if (!wrappers.exists(path)) wrappers[path] = new(path);
    return wrappers[path];
  endfunction

  function automatic bd_row_t width_mask(int unsigned width);
    return (width >= BD_ROW_W) ? '1 : ~('1 << width);
  endfunction

  function automatic bd_word_t random_word();
    return {$urandom, $urandom};
  endfunction

  // Wrapper registration
  function automatic void bd_register_wrapper(string scope, int unsigned depth, int unsigned width);
    bd_wrapper entry;
    entry = wrapper_entry(parent_scope(scope));
    if (width > BD_ROW_W) $fatal(1, "%s: %0d bits do not fit the back door", entry.path, width);
    entry.described = 1'b1;
    entry.depth = depth;
    entry.width = width;
  endfunction

  // Macro models
  function automatic int unsigned bd_macro_register(string scope, int unsigned depth,
                                                    int unsigned width);
    string marker;
    int position;
    int unsigned column;
    int unsigned id;
    bd_wrapper entry;

    marker   = ".gen_macro.gen_column[";
    position = find_text(scope, marker);
    if (position < 0) $fatal(1, "%s: SRAM macro instantiated outside a RAM wrapper", scope);
    if (width > BD_MACRO_W) $fatal(1, "%s: macro wider than %0d bits", scope, BD_MACRO_W);
    column = scope.substr(position + marker.len(), scope.len() - 1).atoi();
    entry  = wrapper_entry(scope.substr(0, position - 1));
    if (entry.column_ids.exists(column)) $fatal(1, "%s: column registered twice", scope);

    id = macros.size();
    macros.push_back('{depth: depth, width: width, base: macro_words.size()});
    macro_owners.push_back(entry);
    for (int unsigned row = 0; row < depth; row++) begin
      macro_words.push_back(random_word() & bd_word_t'(width_mask(width)));
    end
    entry.column_ids[column] = id;
    return id;
  endfunction

  function automatic bd_word_t bd_macro_read(int unsigned id, int unsigned row);
    return macro_words[macros[id].base+row];
  endfunction

  // Read watch on chosen macros, so a test can see when the design reads a row
  bit watched[int unsigned];
  int unsigned watch_rows[int unsigned][$];

  function automatic void bd_macro_read_port(int unsigned id, int unsigned row);
    if (watched.exists(id)) watch_rows[id].push_back(row);
  endfunction

  function automatic void bd_macro_write(int unsigned id, int unsigned row, bd_word_t value,
                                         bd_word_t mask);
    int unsigned index;
    bd_word_t column_mask;
    index = macros[id].base + row;
    column_mask = mask & bd_word_t'(width_mask(macros[id].width));
    macro_words[index] = (macro_words[index] & ~column_mask) | (value & column_mask);
  endfunction

  // Writes from a macro's own ports, which the testbench may watch
  function automatic void bd_macro_port_write(int unsigned id, int unsigned row, bd_word_t value,
                                              bd_word_t mask);
    bd_macro_write(id, row, value, mask);
    if (macro_owners[id].watched) bd_written.push_back('{path: macro_owners[id].path, row: row});
  endfunction

  // Flop arrays in the wrappers
  function automatic int unsigned bd_flop_register(string scope, int unsigned depth,
                                                   int unsigned width);
    int unsigned id;
    bd_wrapper   entry;

    entry = wrapper_entry(parent_scope(parent_scope(scope)));
    if (entry.has_flops) $fatal(1, "%s: flop array registered twice", scope);
    id = flops.size();
    flops.push_back('{depth: depth, width: width, base: flop_rows.size()});
    for (int unsigned row = 0; row < depth; row++) flop_rows.push_back('0);
    entry.has_flops = 1'b1;
    entry.flop_id   = id;
    return id;
  endfunction

  function automatic void bd_flop_mirror(int unsigned id, int unsigned row, bd_row_t value);
    flop_rows[flops[id].base+row] = value & width_mask(flops[id].width);
  endfunction

  function automatic bit bd_flop_take_poke(int unsigned id, output int unsigned row,
                                           output bd_row_t value);
    foreach (pokes[index]) begin
      if (pokes[index].id == id) begin
        row   = pokes[index].row;
        value = pokes[index].value;
        pokes.delete(index);
        return 1'b1;
      end
    end
    row   = 0;
    value = '0;
    return 1'b0;
  endfunction

  // Geometry of a macro wrapper compiled without FL2_SRAM_BACKDOOR, which does not describe
  // itself. Flop arrays have no mirror then and stay out of reach.
  function automatic void bd_describe(string wrapper_path, int unsigned depth, int unsigned width);
    bd_wrapper entry;
    if (!wrappers.exists(wrapper_path)) begin
      $fatal(1, "back door: no RAM wrapper registered at %s", wrapper_path);
    end
    entry = wrappers[wrapper_path];
    if (entry.described) return;
    if (entry.column_ids.size() == 0) $fatal(1, "back door: %s has no macros", wrapper_path);
    if (width > BD_ROW_W) $fatal(1, "%s: %0d bits do not fit the back door", wrapper_path, width);
    entry.described = 1'b1;
    entry.depth = depth;
    entry.width = width;
  endfunction

  function automatic void bd_watch_writes(string wrapper_path);
    if (!wrappers.exists(wrapper_path)) begin
      $fatal(1, "back door: no RAM wrapper registered at %s", wrapper_path);
    end
    wrappers[wrapper_path].watched = 1'b1;
  endfunction

  // Lookup with the checks every access needs
  function automatic bd_wrapper checked_wrapper(string wrapper_path, int unsigned row);
    bd_wrapper   entry;
    int unsigned columns;

    if (!wrappers.exists(wrapper_path)) begin
      $fatal(1, "back door: no RAM wrapper registered at %s", wrapper_path);
    end
    entry = wrappers[wrapper_path];
    if (!entry.described) begin
      $fatal(1, "back door: %s did not describe itself, compile the RTL with FL2_SRAM_BACKDOOR",
             wrapper_path);
    end
    if (row >= entry.depth) begin
      $fatal(1, "back door: row %0d is outside %s (%0d rows)", row, wrapper_path, entry.depth);
    end
    if (!entry.has_flops) begin
      if (entry.column_ids.size() == 0) $fatal(1, "back door: %s has no storage", wrapper_path);
      columns = (entry.width + macros[entry.column_ids[0]].width - 1) /
          macros[entry.column_ids[0]].width;
      if (entry.column_ids.size() != columns) begin
        $fatal(1, "back door: %s has %0d of %0d macro columns", wrapper_path,
               entry.column_ids.size(), columns);
      end
    end
    return entry;
  endfunction

  // Testbench access
  function automatic bit bd_exists(string wrapper_path);
    return wrappers.exists(wrapper_path);
  endfunction

  function automatic int unsigned bd_width(string wrapper_path);
    bd_wrapper entry;
    entry = checked_wrapper(wrapper_path, 0);
    return entry.width;
  endfunction

  function automatic int unsigned bd_depth(string wrapper_path);
    bd_wrapper entry;
    entry = checked_wrapper(wrapper_path, 0);
    return entry.depth;
  endfunction

  function automatic bit bd_is_macro(string wrapper_path);
    bd_wrapper entry;
    entry = checked_wrapper(wrapper_path, 0);
    return !entry.has_flops;
  endfunction

  function automatic bd_row_t bd_read_row(string wrapper_path, int unsigned row);
    bd_wrapper entry;
    bd_row_t value;
    int unsigned column_width;

    entry = checked_wrapper(wrapper_path, row);
    if (entry.has_flops) return flop_rows[flops[entry.flop_id].base+row];
    value = '0;
    foreach (entry.column_ids[column]) begin
      column_width = macros[entry.column_ids[column]].width;
      value |= bd_row_t'(bd_macro_read(entry.column_ids[column], row)) << (column * column_width);
    end
    return value & width_mask(entry.width);
  endfunction

  function automatic void bd_write_row(string wrapper_path, int unsigned row, bd_row_t value);
    bd_wrapper entry;
    bd_row_t mask;
    int unsigned column_width;

    entry = checked_wrapper(wrapper_path, row);
    mask  = width_mask(entry.width);
    if (entry.has_flops) begin
      bd_flop_mirror(entry.flop_id, row, value);
      pokes.push_back('{id: entry.flop_id, row: row, value: value & mask});
      bd_poke_count++;
      return;
    end

    // Padding bits of the last column keep their contents
    if (entry.watched) bd_written.push_back('{path: wrapper_path, row: row});
    foreach (entry.column_ids[column]) begin
      column_width = macros[entry.column_ids[column]].width;
      bd_macro_write(entry.column_ids[column], row, bd_word_t'(value >> (column * column_width)),
                     bd_word_t'(mask >> (column * column_width)));
    end
  endfunction

  // Rows the design has read through the port of one column since the last call
  function automatic void bd_watch(string wrapper_path, int unsigned column);
    bd_wrapper entry;
    entry = checked_wrapper(wrapper_path, 0);
    if (entry.has_flops || !entry.column_ids.exists(column)) begin
      $fatal(1, "back door: %s has no macro column %0d to watch", wrapper_path, column);
    end
    watched[entry.column_ids[column]] = 1'b1;
    watch_rows[entry.column_ids[column]].delete();
  endfunction

  function automatic void bd_take_reads(string wrapper_path, int unsigned column,
                                        ref int unsigned rows[$]);
    bd_wrapper entry;
    int unsigned id;
    entry = checked_wrapper(wrapper_path, 0);
    id = entry.column_ids[column];
    rows = watch_rows[id];
    watch_rows[id].delete();
  endfunction

  function automatic void bd_flip(string wrapper_path, int unsigned row, int unsigned bit_index);
    bd_row_t value;
    if (bit_index >= bd_width(wrapper_path)) begin
      $fatal(1, "back door: bit %0d is outside %s", bit_index, wrapper_path);
    end
    value = bd_read_row(wrapper_path, row);
    value[bit_index] = ~value[bit_index];
    bd_write_row(wrapper_path, row, value);
  endfunction

endpackage
