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

  function automatic int register_macro(input string path, input string kind, input int depth,
                                        input int width);
    macro_info_t info;
    info.path  = path;
    info.kind  = kind;
    info.depth = depth;
    info.width = width;
    macros.push_back(info);
    return macros.size() - 1;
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
