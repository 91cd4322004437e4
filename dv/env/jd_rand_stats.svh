// Draw counts of the random classes

class jd_rand_stats;
  static int unsigned counts[string];
  static int unsigned failures;
  static string messages[$];

  // Count a draw or a corner of a class; a corner seen zero times is still listed
  static function void note(string name, bit hit = 1);
    if (!counts.exists(name)) counts[name] = 0;
    if (hit) counts[name]++;
  endfunction

  static function int unsigned count(string name);
    return counts.exists(name) ? counts[name] : 0;
  endfunction

  // Record a failed randomize() or a draw that breaks a rule
  static function void fail(string what);
    failures++;
    if (messages.size() < 20) messages.push_back(what);
    if (failures <= 10) $display("[rand] CHECK FAILED: %s", what);
  endfunction

  static function void report();
    $display("[rand] draws and corners per class:");
    foreach (counts[name]) $display("[rand]   %-36s %0d", name, counts[name]);
    $display("[rand] %0d failed draws or rule checks", failures);
  endfunction
endclass
