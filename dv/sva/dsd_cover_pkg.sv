// Hit counts of the cover points in the bound checkers
package dsd_cover_pkg;

  int unsigned hits[string];

  function automatic void declare(string name);
    if (!hits.exists(name)) hits[name] = 0;
  endfunction

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function automatic bit declared(string name);
    return hits.exists(name);
  endfunction

  function automatic int unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function automatic string mod_name(int mod);
    case (mod)
      0: return "qpsk";
      1: return "16qam";
      2: return "64qam";
      default: return "256qam";
    endcase
  endfunction

  // Names separated by commas or plus signs, as a plusarg gives them. The
  // plus sign serves where the test runner splits its options at commas.
  function automatic void split(string text, ref string names[$]);
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "," || text[i] == "+") begin
        if (i > start) names.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // One COVER line per declared point, listed points marked; the listed
  // points that were never hit or are unknown go into missed
  function automatic void report(string listed[$], ref string missed[$]);
    bit wanted[string];
    foreach (listed[i]) wanted[listed[i]] = 1;
    foreach (hits[name]) begin
      $display("COVER %s %0d%s", name, hits[name], wanted.exists(name) ? " listed" : "");
    end
    foreach (listed[i]) begin
      if (count(listed[i]) == 0) missed.push_back(listed[i]);
    end
  endfunction

endpackage
