// Upset campaign of echo_check: VPI access (the shared cmn_upset_vpi.cpp),
// the flop population made from the synthesis with the specification's
// exclusions, the classes of the upset policy and the tally per unit.
package ec_upset_pkg;

  // ---------------------------------------------------------------------------
  // VPI access (tests/common/cmn_upset_vpi.cpp)
  // ---------------------------------------------------------------------------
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

  localparam string DUT_SCOPE = "tb_echo_check_upset.dut.";

  // Pins of one cycle: the counted ones and the diagnostic ones.
  typedef struct packed {
    ec_pkg::out_vec_t     out_vec;
    logic                 fault;
    logic                 cfg_ack;
    logic                 prog_err;
    ec_pkg::fault_cause_t cause;
  } pins_t;

  // The classes of the specification's upset policy; latent is counted with
  // masked and reported on its own line.
  typedef enum int {
    CLASS_MASKED,
    CLASS_LATENT,
    CLASS_FLAGGED,
    CLASS_MISSED,
    NUM_CLASSES
  } upset_class_e;

  function automatic string class_name(upset_class_e cls);
    case (cls)
      CLASS_MASKED: return "masked";
      CLASS_LATENT: return "latent";
      CLASS_FLAGGED: return "flagged";
      default: return "missed";
    endcase
  endfunction

  // A count right-aligned in a column of the given width.
  function automatic string column(int value, int width);
    string text;
    text = $sformatf("%0d", value);
    while (text.len() < width) text = {" ", text};
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Population: every flop bit of the synthesis, read from the list the
  // build made, minus the exclusions of the specification's upset policy
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;       // RTL name, hierarchical below echo_check
    int    bit_index;  // bit of the packed variable
    int    var_id;     // VPI handle id
    string unit;       // instance path of the unit holding it
  } target_t;

  class ec_upset_population;
    target_t targets[$];
    int var_ids[string];
    int unit_bits[string];
    int excluded[string];
    string problems[$];
    int unsigned listed_bits;
    // Every flop variable (population and exclusions), every one outside
    // the program store, and the architectural state compared at the end
    // of a window.
    int full_set;
    int rest_set;
    int arch_set;
    string full_names[$];
    string arch_names[$];

    // The program store's state: its two arrays, and its write register,
    // which holds a word on its way into them (valid, the bank bit and its
    // copy, addr, data).
    static function void store_register_names(ref string names[$]);
      names.delete();
      names.push_back("u_store.write_valid_q");
      names.push_back("u_store.write_bank_q");
      names.push_back("u_store.write_bank_copy_q");
      names.push_back("u_store.write_addr_q");
      names.push_back("u_store.write_data_q");
    endfunction

    static function bit is_store_array(string name);
      for (int b = 0; b < int'(ec_pkg::NBANKS); b++) begin
        if (name == $sformatf("u_store.gen_bank[%0d].u_bank.mem_q", b)) return 1'b1;
      end
      return 1'b0;
    endfunction

    static function bit is_store_register(string name);
      string names[$];
      store_register_names(names);
      foreach (names[i]) if (name == names[i]) return 1'b1;
      return 1'b0;
    endfunction

    static function bit is_store_state(string name);
      return is_store_array(name) || is_store_register(name);
    endfunction

    // Every program store variable by name; each must be in the flop list.
    static function void store_state_names(ref string names[$]);
      store_register_names(names);
      for (int b = 0; b < int'(ec_pkg::NBANKS); b++)
      names.push_back($sformatf("u_store.gen_bank[%0d].u_bank.mem_q", b));
    endfunction

    // Reasons, from the specification: the program store (its arrays and
    // the write register feeding them) and the input sample are shared by
    // both machines, and the slots' in-operand fields carry that one input
    // sample to the checker, so an upset in any of them is executed
    // identically by both machines and is not covered.
    static function string exclusion_of(string name, int bit_index);
      ec_pkg::pipe_slot_t in_operand_mask;
      in_operand_mask = '0;
      in_operand_mask.in_operand = '1;
      if (is_store_array(name)) return "program store array (shared by both machines)";
      if (is_store_register(name))
        return "program store write register (a word on its way into the shared store)";
      if (name == "in_sample_q") return "input sample (shared by both machines)";
      if ((name == "u_pipe.p3_q" || name == "u_pipe.p2_q" || name == "u_pipe.rt_q") &&
          bit_index < $bits(
              ec_pkg::pipe_slot_t
          ) && in_operand_mask[bit_index])
        return "in-operand field of a pipeline slot (the shared input sample)";
      return "";
    endfunction

    static function string unit_of(string name);
      for (int i = name.len() - 1; i >= 0; i--) begin
        if (name[i] == ".") return name.substr(0, i - 1);
      end
      return "echo_check";
    endfunction

    local function int open_var(string name);
      int id;
      if (var_ids.exists(name)) return var_ids[name];
      id = cmn_upset_open({DUT_SCOPE, name});
      if (id < 0) problems.push_back($sformatf("listed flop %s cannot be reached by name", name));
      var_ids[name] = id;
      if (id >= 0) begin
        cmn_upset_add(full_set, id);
        full_names.push_back(name);
        if (!is_store_state(name)) cmn_upset_add(rest_set, id);
      end
      return id;
    endfunction

    function void add_arch(string name);
      if (!var_ids.exists(name) || var_ids[name] < 0) begin
        problems.push_back($sformatf("architectural state %s is not in the flop list", name));
        return;
      end
      cmn_upset_add(arch_set, var_ids[name]);
      arch_names.push_back(name);
    endfunction

    // Reads the list; every listed variable must be reachable and wide
    // enough for its listed bits, or the run fails.
    function void load(string path);
      int fd;
      string line;
      string name;
      int bit_index;
      string reason;
      int id;
      full_set = cmn_upset_new_set();
      rest_set = cmn_upset_new_set();
      arch_set = cmn_upset_new_set();
      listed_bits = 0;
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
        listed_bits++;
        id = open_var(name);
        if (id >= 0 && bit_index >= cmn_upset_size(id))
          problems.push_back(
              $sformatf(
              "listed bit %0d of %s is beyond its %0d bits", bit_index, name, cmn_upset_size(id)));
        reason = exclusion_of(name, bit_index);
        if (reason != "") begin
          if (excluded.exists(reason)) excluded[reason]++;
          else excluded[reason] = 1;
          continue;
        end
        targets.push_back('{name: name, bit_index: bit_index, var_id: id, unit: unit_of(name)});
        if (unit_bits.exists(unit_of(name))) unit_bits[unit_of(name)]++;
        else unit_bits[unit_of(name)] = 1;
      end
      $fclose(fd);
      if (listed_bits == 0) problems.push_back("flop list is empty");
      if (excluded.num() != 4)
        problems.push_back($sformatf("%0d of the 4 exclusions matched the flop list", excluded.num()
                           ));
      // Architectural state: both register files, both PCs and bank
      // selects, and the output port registers.
      add_arch("u_pipe.u_rf.mem_q");
      add_arch("u_shadow.u_rf.mem_q");
      add_arch("u_pipe.pc_q");
      add_arch("u_shadow.pc_q");
      add_arch("u_pipe.bank_q");
      add_arch("u_shadow.bank_q");
      add_arch("u_out.copy_q");
    endfunction

    function void report();
      string key;
      $display("population: %0d flop bits listed by the synthesis, %0d upset targets", listed_bits,
               targets.size());
      if (excluded.first(key) != 0) begin
        do $display("  excluded %s bits: %s", column(excluded[key], 5), key);
            while (excluded.next(key) != 0);
      end
      if (unit_bits.first(key) != 0) begin
        do $display("  unit %-20s %s bits", key, column(unit_bits[key], 5));
            while (unit_bits.next(key) != 0);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // A focused draw: every bit from one flop variable, and the cycle from the
  // whole running part or only from its switch cycles (drain, load, ack)
  // ---------------------------------------------------------------------------
  class ec_focus_item;
    string name;
    bit switch_window;
    target_t bits[$];
    int upsets;
    int missed;
    int count[NUM_CLASSES];

    function new(string spec);
      int at;
      at = -1;
      for (int i = 0; i < spec.len(); i++) if (spec[i] == "@") at = i;
      name = (at < 0) ? spec : spec.substr(0, at - 1);
      switch_window = at >= 0 && spec.substr(at + 1, spec.len() - 1) == "switch";
    endfunction

    function string describe();
      return {name, switch_window ? " in switch cycles" : " in the running part"};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Tally per unit and class
  // ---------------------------------------------------------------------------
  class ec_upset_tally;
    int per_unit[string][NUM_CLASSES];
    int total[NUM_CLASSES];
    int upsets;
    int prog_err_differs;
    int cause_differs;
    int store_differs;
    int other_differs;
    int fault_latency_max;
    int flagged_by_safe_side;

    function void add(string unit, upset_class_e cls);
      if (!per_unit.exists(unit)) begin
        for (int c = 0; c < NUM_CLASSES; c++) per_unit[unit][c] = 0;
      end
      per_unit[unit][cls]++;
      total[cls]++;
      upsets++;
    endfunction

    function int good();
      return total[CLASS_MASKED] + total[CLASS_LATENT] + total[CLASS_FLAGGED];
    endfunction

    function void report();
      string key;
      $display("breakdown per unit (latent counted with masked):");
      $display("  %-20s %7s %7s %7s %7s", "unit", "masked", "latent", "flagged", "missed");
      if (per_unit.first(key) != 0) begin
        do
        $display(
            "  %-20s %s %s %s %s",
            key,
            column(
                per_unit[key][CLASS_MASKED] + per_unit[key][CLASS_LATENT], 7
            ),
            column(
                per_unit[key][CLASS_LATENT], 7
            ),
            column(
                per_unit[key][CLASS_FLAGGED], 7
            ),
            column(
                per_unit[key][CLASS_MISSED], 7
            )
        );
        while (per_unit.next(
            key
        ) != 0);
      end
      $display("  %-20s %s %s %s %s", "all", column(total[CLASS_MASKED] + total[CLASS_LATENT], 7),
               column(total[CLASS_LATENT], 7), column(total[CLASS_FLAGGED], 7), column(
               total[CLASS_MISSED], 7));
    endfunction
  endclass

endpackage
