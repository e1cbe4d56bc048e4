// Registry of RAM macro models for fault injection

// verilator lint_save
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL

package crn_macro_pkg;

  typedef struct {
    string path;
    string kind;
    int    depth;
    int    width;
  } macro_info_t;

  macro_info_t macros[$];

  // A model whose id matches inverts the selected bit at its next write-clock
  // edge. The testbench sets the request, waits one edge and clears it.
  int flip_id = -1;
  int flip_addr = 0;
  int flip_bit_index = 0;

  // Fate of a flipped word after the testbench arms the watch: 1 armed,
  // 2 read while corrupted, 3 overwritten before any read
  int watch_id = -1;
  int watch_addr = 0;
  int watch_state = 0;

  // RAM wrappers, each with the address map of its macro tiles
  typedef struct {
    string path;
    int    depth;
    int    width;
    bit    flops;
    bit    mapped;
    int    tile_depth;
    int    tile_width;
    int    tiles[int];
  } wrapper_info_t;

  wrapper_info_t wrappers[$];

  // A wrapper with flop storage whose id matches inverts one bit through its
  // flip port at the next clock edge. The testbench sets the request at a
  // falling edge and bumps the sequence number.
  int wrapper_flip_id = -1;
  int wrapper_flip_addr = 0;
  int wrapper_flip_bit = 0;
  int wrapper_flip_seq = 0;

  // Held by a testbench process from its request to its clear, because the
  // request is one slot shared by every wrapper and model
  bit flip_lock = 1'b0;

  // Watched words, any number at a time: 1 armed, 2 read while corrupted,
  // 3 overwritten before any read, 4 discarded by the testbench
  typedef struct {
    bit     flops;
    int     id;
    int     addr;
    int     state;
    longint cycle;
  } watch_t;

  watch_t watches[$];
  int     armed[$];
  int     macro_armed[$];
  int     wrapper_armed[$];
  longint cycle_now = 0;

  function automatic int register_macro(input string path, input string kind, input int depth,
                                        input int width);
    macro_info_t info;
    info.path  = path;
    info.kind  = kind;
    info.depth = depth;
    info.width = width;
    macros.push_back(info);
    macro_armed.push_back(0);
    return macros.size() - 1;
  endfunction

  function automatic int register_wrapper(input string path, input int depth, input int width,
                                          input bit flops);
    wrapper_info_t info;
    info.path = path;
    info.depth = depth;
    info.width = width;
    info.flops = flops;
    info.mapped = flops;
    wrappers.push_back(info);
    wrapper_armed.push_back(0);
    return wrappers.size() - 1;
  endfunction

  // Path without its last instance name
  function automatic string parent_of(input string path);
    for (int i = path.len() - 1; i > 0; i--) if (path[i] == ".") return path.substr(0, i - 1);
    return path;
  endfunction

  // Number inside the brackets after a word of a path, -1 when absent
  function automatic int index_after(input string path, input string word);
    int value;
    for (int i = 0; i + word.len() < path.len(); i++) begin
      if (path.substr(i, i + word.len() - 1) == word && path[i+word.len()] == "[") begin
        value = 0;
        for (int j = i + word.len() + 1; j < path.len() && path[j] != "]"; j++)
          value = value * 10 + int'(path[j]) - int'("0");
        return value;
      end
    end
    return -1;
  endfunction

  // Collect the macro tiles of a wrapper by their row and column
  function automatic void map_tiles(input int wrapper);
    string prefix;
    if (wrappers[wrapper].mapped) return;
    prefix = {wrappers[wrapper].path, ".g_macros.g_row["};
    foreach (macros[i]) begin
      string path = macros[i].path;
      if (path.len() > prefix.len() && path.substr(0, prefix.len() - 1) == prefix) begin
        int row = index_after(path, "g_row");
        int col = index_after(path, "g_col");
        wrappers[wrapper].tiles[row*1024+col] = i;
        wrappers[wrapper].tile_depth = macros[i].depth;
        wrappers[wrapper].tile_width = macros[i].width;
      end
    end
    wrappers[wrapper].mapped = 1'b1;
  endfunction

  // Macro, macro word and macro bit that hold a wrapper word's bit, -1 for
  // flop storage or an unknown tile
  function automatic int tile_of(input int wrapper, input int address, input int bit_index,
                                 output int tile_addr, output int tile_bit);
    int key;
    tile_addr = 0;
    tile_bit  = 0;
    if (wrappers[wrapper].flops) return -1;
    map_tiles(wrapper);
    if (wrappers[wrapper].tile_depth == 0) return -1;
    key = (address / wrappers[wrapper].tile_depth) * 1024 + bit_index / wrappers[wrapper].tile_width;
    if (!wrappers[wrapper].tiles.exists(key)) return -1;
    tile_addr = address % wrappers[wrapper].tile_depth;
    tile_bit  = bit_index % wrappers[wrapper].tile_width;
    return wrappers[wrapper].tiles[key];
  endfunction

  // Request a flip of one bit of a wrapper word for the next rising edge, and
  // return the watch key of the word: flop storage, model id and address
  function automatic bit request_flip(input int wrapper, input int address, input int bit_index,
                                      output bit flops, output int id, output int word);
    int tile_addr;
    int tile_bit;
    flops = wrappers[wrapper].flops;
    if (flops) begin
      id = wrapper;
      word = address;
      wrapper_flip_id = wrapper;
      wrapper_flip_addr = address;
      wrapper_flip_bit = bit_index;
      wrapper_flip_seq++;
      return 1'b1;
    end
    id = tile_of(wrapper, address, bit_index, tile_addr, tile_bit);
    word = tile_addr;
    if (id < 0) return 1'b0;
    flip_id = id;
    flip_addr = tile_addr;
    flip_bit_index = tile_bit;
    return 1'b1;
  endfunction

  function automatic void clear_flip();
    flip_id = -1;
    wrapper_flip_id = -1;
  endfunction

  // Wrappers whose path contains a word
  function automatic void find_wrappers(input string word, output int ids[$]);
    ids.delete();
    foreach (wrappers[i]) begin
      if (contains(wrappers[i].path, word)) ids.push_back(i);
    end
  endfunction

  // Arm a watch on a word, returning its number
  function automatic int arm_watch(input bit flops, input int id, input int address);
    watch_t item;
    item.flops = flops;
    item.id = id;
    item.addr = address;
    item.state = 1;
    item.cycle = cycle_now;
    watches.push_back(item);
    armed.push_back(watches.size() - 1);
    if (flops) wrapper_armed[id]++;
    else macro_armed[id]++;
    return watches.size() - 1;
  endfunction

  // End an armed watch with a state
  function automatic void end_watch(input int number, input int state);
    foreach (armed[i]) begin
      if (armed[i] == number) begin
        armed.delete(i);
        break;
      end
    end
    if (watches[number].state != 1) return;
    watches[number].state = state;
    watches[number].cycle = cycle_now;
    if (watches[number].flops) wrapper_armed[watches[number].id]--;
    else macro_armed[watches[number].id]--;
  endfunction

  // A read or write of a word, from a macro model or a flop wrapper
  function automatic void saw_access(input bit flops, input int id, input int address,
                                     input bit write);
    int hits[$];
    foreach (armed[i]) begin
      if (watches[armed[i]].flops == flops && watches[armed[i]].id == id &&
          watches[armed[i]].addr == address)
        hits.push_back(armed[i]);
    end
    foreach (hits[i]) end_watch(hits[i], write ? 3 : 2);
  endfunction

  // Find macros whose path contains a word
  function automatic void find_macros(input string word, output int ids[$]);
    ids.delete();
    foreach (macros[i]) begin
      if (contains(macros[i].path, word)) ids.push_back(i);
    end
  endfunction

  function automatic bit contains(input string text, input string word);
    if (word.len() == 0) return 1;
    for (int i = 0; i + word.len() <= text.len(); i++) begin
      if (text.substr(i, i + word.len() - 1) == word) return 1;
    end
    return 0;
  endfunction

endpackage

// verilator lint_restore
