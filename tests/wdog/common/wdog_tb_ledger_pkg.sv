// Ledgers of the wdog benches: the latency of an event that crosses from
// one clock domain to the other, counted in edges of the destination clock
// and checked against the specification's range, and the history of the
// values a register held, against which a read is judged (never torn).
package wdog_tb_ledger_pkg;

  // Events launched in one domain and seen in the other, in order. The
  // latency of an event is the number of destination edges after the launch
  // up to and including the one at which the destination acts on it.
  class latency_ledger;
    string name;
    cmn_tb_pkg::cmn_tb_report report;
    int unsigned allowed_min;
    int unsigned allowed_max;
    longint unsigned launches[$];
    longint unsigned launched;
    longint unsigned arrived;
    longint unsigned out_of_range;
    int worst;
    int best;
    longint unsigned histogram[int unsigned];

    function new(string name_in, cmn_tb_pkg::cmn_tb_report report_in, int unsigned min_in,
                 int unsigned max_in);
      name = name_in;
      report = report_in;
      allowed_min = min_in;
      allowed_max = max_in;
      launched = 0;
      arrived = 0;
      out_of_range = 0;
      worst = -1;
      best = -1;
    endfunction

    // dest_edges: destination edges counted so far when the launch happens.
    function void launch(longint unsigned dest_edges);
      launches.push_back(dest_edges);
      launched++;
    endfunction

    // The destination acts on the oldest pending event at the edge whose
    // number (counted from 1) is dest_edge.
    function void arrive(longint unsigned dest_edge, string where = "");
      longint unsigned start;
      int latency;
      report.check(
          launches.size() > 0, $sformatf(
          "%s: an arrival at destination edge %0d with nothing launched %s", name, dest_edge, where
          ));
      if (launches.size() == 0) return;
      start   = launches.pop_front();
      latency = int'(dest_edge - start);
      arrived++;
      if (latency > worst) worst = latency;
      if (best < 0 || latency < best) best = latency;
      if (histogram.exists(latency)) histogram[latency]++;
      else histogram[latency] = 1;
      report.check(latency >= int'(allowed_min) && latency <= int'(allowed_max), $sformatf(
                   "%s: latency %0d destination clocks outside [%0d, %0d] %s",
                   name,
                   latency,
                   allowed_min,
                   allowed_max,
                   where
                   ));
      if (latency < int'(allowed_min) || latency > int'(allowed_max)) out_of_range++;
    endfunction

    // Events still pending whose allowed time has passed: lost.
    function void check_overdue(longint unsigned dest_edges, string where = "");
      if (launches.size() == 0) return;
      report.check(dest_edges - launches[0] <= longint'(allowed_max), $sformatf(
                   "%s: an event launched at destination edge %0d not seen by edge %0d %s",
                   name,
                   launches[0],
                   dest_edges,
                   where
                   ));
      if (dest_edges - launches[0] > longint'(allowed_max)) void'(launches.pop_front());
    endfunction

    // A reset of either side drops what is in flight.
    function void flush();
      launches.delete();
    endfunction

    function string summary();
      string text;
      text = $sformatf(
          "%0d launched, %0d arrived, %0d out of range, best %0d, worst %0d;",
          launched,
          arrived,
          out_of_range,
          best,
          worst
      );
      foreach (histogram[latency])
      text = {text, $sformatf(" %0d:%0d", latency, histogram[latency])};
      return text;
    endfunction
  endclass

  // Values a register held, each with the first and the last edge (of its
  // own clock) at whose end it held it.
  typedef struct {
    longint unsigned value;
    longint unsigned first;
    longint unsigned last;
  } held_t;

  class value_history;
    held_t held[$];
    int unsigned depth;

    function new(int unsigned depth_in = 4096);
      depth = depth_in;
    endfunction

    // The register holds value after edge at_edge.
    function void record(longint unsigned value, longint unsigned at_edge);
      held_t item;
      if (held.size() > 0 && held[$].value == value && held[$].last + 1 >= at_edge) begin
        held[$].last = at_edge;
        return;
      end
      item.value = value;
      item.first = at_edge;
      item.last  = at_edge;
      held.push_back(item);
      if (held.size() > depth) void'(held.pop_front());
    endfunction

    // Did the register hold value after some edge in [from_edge, to_edge]?
    function bit held_between(longint unsigned value, longint unsigned from_edge,
                              longint unsigned to_edge);
      for (int idx = held.size() - 1; idx >= 0; idx--) begin
        if (held[idx].last < from_edge) return 1'b0;
        if (held[idx].first <= to_edge && held[idx].value == value) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Did it ever hold value (within the kept depth)?
    function bit held_ever(longint unsigned value);
      foreach (held[idx]) if (held[idx].value == value) return 1'b1;
      return 1'b0;
    endfunction

    function void clear();
      held.delete();
    endfunction
  endclass

endpackage
