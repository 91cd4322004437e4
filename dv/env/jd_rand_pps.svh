// Random reference PPS fault scenarios

class jd_rand_pps_fault;
  typedef enum bit [2:0] {
    PpsMissing,
    PpsDoubled,
    PpsGlitch,
    PpsOutside,
    PpsLoss
  } kind_e;

  rand kind_e kind;
  rand bit [2:0] gap;
  rand bit [2:0] lost;
  rand bit [8:0] doubled_offset;
  rand bit [2:0] glitch_width;
  rand bit [11:0] outside_shift;
  rand bit outside_early;

  // Register settings the scenario is drawn for, and the acceptance window in serializer bins
  int unsigned loss_count = 3;
  int unsigned glitch_min = 8;
  int unsigned window_bins = 427;

  // Cleared once a scenario holds a loss, because each relock takes about a dozen intervals
  bit allow_loss = 1;

  constraint c_kind {
    kind <= PpsLoss;
    !allow_loss -> kind != PpsLoss;
  }

  constraint c_fault {
    gap inside {[1 : 3]};
    kind == PpsMissing -> lost inside {[1 : loss_count - 1]};
    kind == PpsLoss -> lost inside {[loss_count : loss_count + 2]};
    !(kind inside {PpsMissing, PpsLoss}) -> lost == 0;

    // Past the front end's dead time and inside the window
    doubled_offset inside {[192 : 400]};
    glitch_width inside {[1 : glitch_min - 1]};

    // Far enough outside the window that the loop's residual error cannot bring it back in
    outside_shift inside {[window_bins + 64 : 4000]};
  }

  function bit legal();
    if (kind > PpsLoss || gap < 1 || gap > 3 || (!allow_loss && kind == PpsLoss)) return 0;
    if (kind == PpsMissing && (lost < 1 || lost >= loss_count)) return 0;
    if (kind == PpsLoss && (lost < loss_count || lost > loss_count + 2)) return 0;
    if (!(kind inside {PpsMissing, PpsLoss}) && lost != 0) return 0;
    if (doubled_offset < 192 || doubled_offset > 400 || doubled_offset >= window_bins) return 0;
    if (glitch_width < 1 || glitch_width >= glitch_min) return 0;
    return outside_shift > window_bins + 63 && outside_shift <= 4000;
  endfunction

  function bit draw();
    if (!randomize()) begin
      jd_rand_stats::fail("pps_fault: randomize() failed");
      return 0;
    end
    if (!legal()) jd_rand_stats::fail({"pps_fault: draw breaks its rules: ", describe()});
    jd_rand_stats::note("pps_fault");
    jd_rand_stats::note({"pps_fault ", kind.name()});
    jd_rand_stats::note("pps_fault outside early", kind == PpsOutside && outside_early);
    jd_rand_stats::note("pps_fault outside late", kind == PpsOutside && !outside_early);
    jd_rand_stats::note("pps_fault glitch of one bin", kind == PpsGlitch && glitch_width == 1);
    jd_rand_stats::note("pps_fault loss of exactly LOSS_COUNT", kind == PpsLoss && lost == loss_count);
    return 1;
  endfunction

  function string describe();
    case (kind)
      PpsMissing, PpsLoss: return $sformatf("%s of %0d edges after %0d intervals", kind.name(), lost, gap);
      PpsDoubled: return $sformatf("%s %0d bins after the edge, after %0d intervals", kind.name(), doubled_offset, gap);
      PpsGlitch: return $sformatf("%s of %0d bins after %0d intervals", kind.name(), glitch_width, gap);
      default: return $sformatf("%s %s by %0d bins after %0d intervals", kind.name(), outside_early ? "early" : "late",
                                outside_shift, gap);
    endcase
  endfunction
endclass

class jd_rand_pps_scenario;
  rand bit [3:0] count;
  jd_rand_pps_fault faults[$];

  constraint c_count {count inside {[3 : 4]};}

  // Draw the faults one by one, because array sizes do not randomize reliably here
  function void post_randomize();
    faults.delete();
    for (int i = 0; i < int'(count); i++) begin
      jd_rand_pps_fault fault = new();
      fault.allow_loss = 1;
      foreach (faults[j]) if (faults[j].kind == jd_rand_pps_fault::PpsLoss) fault.allow_loss = 0;
      void'(fault.draw());
      faults.push_back(fault);
    end
  endfunction

  function bit draw();
    if (!randomize()) begin
      jd_rand_stats::fail("pps_scenario: randomize() failed");
      return 0;
    end
    if (count < 3 || count > 4 || faults.size() != count)
      jd_rand_stats::fail($sformatf("pps_scenario: %0d faults drawn for a count of %0d", faults.size(), count));
    jd_rand_stats::note("pps_scenario");
    return 1;
  endfunction
endclass
