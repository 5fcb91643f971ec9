// Upset campaigns of the companion blocks: VPI access (cmn_upset_vpi.cpp)
// and the flop population read from the list a build makes from the
// block's synthesis, every flop bit by RTL name and bit.
package cmn_upset_pkg;

  import "DPI-C" function int cmn_upset_open(input string name);
  import "DPI-C" function int cmn_upset_size(input int id);
  import "DPI-C" function int cmn_upset_bit(
    input int id,
    input int bit_index
  );
  import "DPI-C" function void cmn_upset_flip(
    input int id,
    input int bit_index
  );
  import "DPI-C" function int cmn_upset_new_set();
  import "DPI-C" function void cmn_upset_add(
    input int set,
    input int id
  );
  import "DPI-C" function void cmn_upset_clear(input int set);
  import "DPI-C" function void cmn_upset_record(
    input int set,
    input int slot
  );
  import "DPI-C" function int cmn_upset_first_diff(
    input int set,
    input int slot
  );
  import "DPI-C" function void cmn_upset_restore(
    input int set,
    input int slot
  );
  import "DPI-C" function string cmn_upset_exe_dir();

  // One flop bit of the population.
  typedef struct {
    string name;       // RTL name, hierarchical below the block's top
    int    bit_index;  // bit of the packed variable
    int    var_id;     // VPI handle id
    string unit;       // instance path of the unit holding it
  } target_t;

  // Every flop bit of the list; full_set holds every listed variable, for
  // recording and restoring a cycle's whole state.
  class cmn_upset_population;
    string scope;
    target_t targets[$];
    int var_ids[string];
    int unit_bits[string];
    string problems[$];
    int full_set;
    string full_names[$];

    function new(string scope_in);
      scope = scope_in;
      full_set = cmn_upset_new_set();
    endfunction

    static function string unit_of(string name);
      for (int i = name.len() - 1; i >= 0; i--) begin
        if (name[i] == ".") return name.substr(0, i - 1);
      end
      return "(top)";
    endfunction

    local function int open_var(string name);
      int id;
      if (var_ids.exists(name)) return var_ids[name];
      id = cmn_upset_open({scope, name});
      if (id < 0) problems.push_back($sformatf("listed flop %s cannot be reached by name", name));
      var_ids[name] = id;
      if (id >= 0) begin
        cmn_upset_add(full_set, id);
        full_names.push_back(name);
      end
      return id;
    endfunction

    // Reads the list; every listed variable must be reachable and wide
    // enough for its listed bits, or the campaign fails.
    function void load(string path);
      int fd;
      string line;
      string name;
      int bit_index;
      int id;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        problems.push_back($sformatf("flop list %s cannot be read", path));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%s %d", name, bit_index) != 2) begin
          problems.push_back($sformatf("flop list line not understood: %s", line));
          continue;
        end
        id = open_var(name);
        if (id < 0) continue;
        if (bit_index >= cmn_upset_size(id)) begin
          problems.push_back(
              $sformatf(
              "listed bit %0d of %s is beyond its %0d bits", bit_index, name, cmn_upset_size(id)));
          continue;
        end
        targets.push_back('{name: name, bit_index: bit_index, var_id: id, unit: unit_of(name)});
        if (unit_bits.exists(unit_of(name))) unit_bits[unit_of(name)]++;
        else unit_bits[unit_of(name)] = 1;
      end
      $fclose(fd);
      if (targets.size() == 0) problems.push_back("flop list holds no reachable flop bit");
    endfunction

    function void report();
      string key;
      $display("population: %0d flop bits in %0d variables", targets.size(), full_names.size());
      if (unit_bits.first(key) != 0) begin
        do $display("  unit %-28s %5d bits", key, unit_bits[key]); while (unit_bits.next(key) != 0);
      end
    endfunction
  endclass

endpackage
