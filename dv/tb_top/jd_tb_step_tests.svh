// Commanded steps at the top level

    // Time in 2^-32 ns, wide enough for seconds and signed for steps
    typedef logic signed [127:0] wide_time_t;
    localparam wide_time_t AddendTu = wide_time_t'(64'h1_E000_0000);
    localparam wide_time_t NsTu = wide_time_t'(1) <<< 32;
    localparam wide_time_t SecondTu = wide_time_t'(64'd1_000_000_000) <<< 32;
    localparam longint StepDelay = 64;
    localparam int unsigned ResetBusyCycles = 3;

    // Steps as the specification applies them: cycle J and amount
    longint step_effect[$];
    wide_time_t step_amount[$];

    // Time of cycle c after reset by the counting rule, with every step from its cycle J
    function wide_time_t spec_time(longint c);
      wide_time_t value;
      longint n = c - env.cycle_r - longint'(ResetBusyCycles);
      value = n <= 0 ? wide_time_t'(0) : wide_time_t'(n) * AddendTu;
      foreach (step_effect[i]) if (c >= step_effect[i]) value += step_amount[i];
      return value;
    endfunction

    static function wide_time_t step_value(longint sec, longint ns, longint unsigned frac);
      if (ns >= 1_000_000_000 || ns <= -1_000_000_000) return 0;
      return wide_time_t'(sec) * SecondTu + wide_time_t'(ns) * NsTu + wide_time_t'(frac);
    endfunction

    // Reset the block and return at the falling edge of cycle R - 1 with cycle R known
    task reset_for_steps();
      reset_block(8);
      @(negedge bus.clk);
      step_effect.delete();
      step_amount.delete();
      check(longint'(env.cycle) == env.cycle_r - 1, $sformatf("reset ended in cycle %0d, cycle R is %0d", env.cycle,
                                                           env.cycle_r));
    endtask

    static function string time_text(wide_time_t value);
      wide_time_t sec = value / SecondTu;
      wide_time_t rest = value - sec * SecondTu;
      return $sformatf("%0d s %0d ns frac 0x%08h", sec, rest >>> 32, 32'(rest));
    endfunction

    // Start one APB transfer with its setup phase in a given cycle and wait for its end
    task apb_at(bit write, logic [11:0] addr, logic [31:0] data, longint setup_cycle, output logic [31:0] rdata,
                output bit err);
      // Queue at a falling edge, where the environment's cycle count is settled
      if (bus.clk === 1'b1) @(negedge bus.clk);
      while (longint'(env.cycle) < setup_cycle - 1) @(negedge bus.clk);
      check(longint'(env.cycle) == setup_cycle - 1 && env.apb.completed == env.apb.issued,
            $sformatf("APB transfer to 0x%03h cannot start in cycle R + %0d", addr, setup_cycle - env.cycle_r));
      apb_transfer(write, addr, data, rdata, err);
      check(longint'(env.apb.done_cycle) - 2 == setup_cycle,
            $sformatf("APB transfer to 0x%03h set up in cycle R + %0d, planned R + %0d", addr,
                      longint'(env.apb.done_cycle) - 2 - env.cycle_r, setup_cycle - env.cycle_r));
    endtask

    // Two writes back to back, the first set up in a given cycle and the second two cycles later
    task write_pair(logic [11:0] first_addr, logic [31:0] first_data, logic [11:0] second_addr,
                    logic [31:0] second_data, longint setup_cycle, output bit first_err, output bit second_err);
      int unsigned first, second;
      if (bus.clk === 1'b1) @(negedge bus.clk);
      while (longint'(env.cycle) < setup_cycle - 1) @(negedge bus.clk);
      check(longint'(env.cycle) == setup_cycle - 1 && env.apb.completed == env.apb.issued,
            $sformatf("APB pair cannot start in cycle R + %0d", setup_cycle - env.cycle_r));
      first = env.apb.push(1, first_addr, first_data, 4'hF);
      second = env.apb.push(1, second_addr, second_data, 4'hF);
      while (env.apb.completed < first) @(posedge bus.clk);
      first_err = env.apb.last_err;
      check(longint'(env.apb.done_cycle) - 2 == setup_cycle, "first write of the pair not in its planned cycle");
      while (env.apb.completed < second) @(posedge bus.clk);
      second_err = env.apb.last_err;
      check(longint'(env.apb.done_cycle) - 4 == setup_cycle, "second write of the pair not in its planned cycle");
    endtask

    task write_at(logic [11:0] addr, logic [31:0] data, longint setup_cycle, output bit err);
      logic [31:0] unused;
      apb_at(1, addr, data, setup_cycle, unused, err);
    endtask

    // Read the TIME registers from a given setup cycle and compare them with the specification
    task time_at(longint setup_cycle, output wide_time_t value, input string what);
      logic [31:0] lo, hi, nsv, frac;
      bit err;
      wide_time_t expected = spec_time(setup_cycle);
      apb_at(0, RegTimeSecLo, 32'h0, setup_cycle, lo, err);
      reg_read(RegTimeSecHi, hi);
      reg_read(RegTimeNs, nsv);
      reg_read(RegTimeFrac, frac);
      value = wide_time_t'({hi[15:0], lo}) * SecondTu + (wide_time_t'(nsv[29:0]) <<< 32) + wide_time_t'(frac);
      check(nsv[29:0] < 30'd1_000_000_000 && nsv[31:30] == 2'b00,
            $sformatf("%s: TIME_NS 0x%08h in cycle R + %0d is not below 10^9", what, nsv, setup_cycle - env.cycle_r));
      check(value == expected, $sformatf("%s: time %s in cycle R + %0d, expected %s", what, time_text(value),
                                         setup_cycle - env.cycle_r, time_text(expected)));
    endtask

    // Read the time every 20 cycles over a span, each against the specification and never below the last
    task time_span(longint first_cycle, longint last_cycle, string what, ref wide_time_t last_value);
      wide_time_t value;
      for (longint c = first_cycle; c <= last_cycle; c += 20) begin
        time_at(c, value, what);
        check(value >= last_value, $sformatf("%s: time %s in cycle R + %0d below the earlier %s", what,
                                             time_text(value), c - env.cycle_r, time_text(last_value)));
        last_value = value;
      end
    endtask

    // STATUS.STEP_BUSY after reset by the specification: R to R + 2 before the resynchronization, which is
    // taken in R + 3 and keeps it set for the next 63 cycles
    function bit reset_busy(longint offset);
      return offset < longint'(ResetBusyCycles) ||
          (offset > longint'(ResetBusyCycles) && offset <= longint'(ResetBusyCycles) + StepDelay - 1);
    endfunction

    // A CMD.STEP set up in each of the first cycles after reset, against STATUS.STEP_BUSY and the time
    task test_step_after_reset();
      int offsets[] = '{0, 1, 2, 3, 4, 66, 67};
      logic [31:0] data;
      bit err;

      // Read STATUS.STEP_BUSY once after each reset, in each of the first cycles and around the end of the
      // resynchronization
      for (int o = 0; o < 70; o++) begin
        if (o >= 8 && o < 62) continue;
        reset_for_steps();
        apb_at(0, RegStatus, 32'h0, env.cycle_r + o, data, err);
        check(!err && data[10] == reset_busy(o),
              $sformatf("STATUS read set up in cycle R + %0d: STEP_BUSY %0d, expected %0d", o, data[10],
                        reset_busy(o)));
        $display("[%0d] STATUS read set up in cycle R + %0d: STEP_BUSY %0d", env.cycle, o, data[10]);
      end

      foreach (offsets[i]) begin
        longint r_cycle, setup, access, effect;
        longint step_ns = 123_456_789 + 1000 * offsets[i];
        bit refused = reset_busy(offsets[i]);
        wide_time_t last_value = 0;
        wide_time_t value;
        reset_for_steps();
        r_cycle = env.cycle_r;
        setup = r_cycle + offsets[i];
        access = setup + 1;

        // Write STEP_NS in the transfer before the command where there is room for it
        if (offsets[i] >= 2) begin
          bit ns_err;
          write_pair(RegStepNs, 32'(step_ns), RegCmd, 32'h1 << CmdStep, setup - 2, ns_err, err);
          check(!ns_err, "STEP_NS write after reset answered PSLVERR");
        end else begin
          step_ns = 0;
          write_at(RegCmd, 32'h1 << CmdStep, setup, err);
        end
        check(err == refused, $sformatf("CMD.STEP set up in cycle R + %0d: PSLVERR %0d, expected %0d", offsets[i],
                                        err, refused));
        if (refused) begin
          reg_read(RegWriteRefusal, data);
          check(data == {4'h0, RegCmd, 13'h0, 3'b100},
                $sformatf("WRITE_REFUSAL 0x%08h after the refused CMD.STEP, expected 0x%08h", data,
                          {4'h0, RegCmd, 13'h0, 3'b100}));
          time_span(longint'(env.cycle) + 4, r_cycle + 220, $sformatf("refused step at R + %0d", offsets[i]),
                    last_value);
          $display("[%0d] CMD.STEP set up in cycle R + %0d refused, time unstepped to R + 220", env.cycle,
                   offsets[i]);
          continue;
        end

        // Hold the request while the time base is busy after reset, then apply it 64 cycles on
        effect = access + 1 + StepDelay;
        if (access + 1 <= r_cycle + longint'(ResetBusyCycles) + StepDelay - 1)
          effect = r_cycle + longint'(ResetBusyCycles) + StepDelay + StepDelay;
        step_effect.push_back(effect);
        step_amount.push_back(step_value(0, step_ns, 0));
        apb_at(0, RegStatus, 32'h0, access + 4, data, err);
        check(data[10], "STATUS.STEP_BUSY 0 three cycles after the access of an accepted CMD.STEP");
        time_span(access + 10, effect - 20, $sformatf("step set up at R + %0d", offsets[i]), last_value);
        time_at(effect, value, "in cycle J of the step");
        check(value >= last_value, "time in cycle J below the time before it");
        last_value = value;
        apb_at(0, RegStatus, 32'h0, effect + 20, data, err);
        check(!data[10], $sformatf("STATUS.STEP_BUSY 1 after cycle J = R + %0d", effect - r_cycle));
        time_span(effect + 24, effect + 104, $sformatf("after the step set up at R + %0d", offsets[i]), last_value);
        $display("[%0d] CMD.STEP set up in cycle R + %0d taken, %0d ns applied in cycle R + %0d", env.cycle,
                 offsets[i], step_ns, effect - r_cycle);
      end
    endtask

    // Command one step with its registers written first, the command set up in a given cycle
    task step_at(longint sec, longint ns, logic [31:0] frac, longint setup, output longint effect);
      bit err;
      logic [31:0] status;
      write_at(RegStepSecLo, 32'(sec), setup - 16, err);
      check(!err, "STEP_SEC_LO write answered PSLVERR");
      write_at(RegStepSecHi, 32'(sec >>> 32) & 32'hFFFF, setup - 12, err);
      check(!err, "STEP_SEC_HI write answered PSLVERR");
      write_at(RegStepNs, 32'(ns) & 32'h7FFF_FFFF, setup - 8, err);
      check(!err, "STEP_NS write answered PSLVERR");
      write_at(RegStepFrac, frac, setup - 4, err);
      check(!err, "STEP_FRAC write answered PSLVERR");
      write_at(RegCmd, 32'h1 << CmdStep, setup, err);
      check(!err, $sformatf("CMD.STEP in cycle R + %0d answered PSLVERR", setup - env.cycle_r));
      apb_at(0, RegStatus, 32'h0, setup + 5, status, err);
      check(status[10], $sformatf("STATUS.STEP_BUSY 0 after the CMD.STEP of %0d s %0d ns", sec, ns));
      effect = setup + 1 + 1 + StepDelay;
      step_effect.push_back(effect);
      step_amount.push_back(step_value(sec, ns, frac));
    endtask

    // Steps of nearly 10^9 ns taken where the time crosses a seconds boundary in the same cycle
    task test_step_rollover();
      typedef struct {
        string name;
        longint sec;
        longint ns;
        logic [31:0] frac;
        wide_time_t before_boundary;
      } case_t;
      case_t cases[$];
      longint setup;
      cases.push_back('{"+999999999.99 ns, double carry", 0, 999_999_999, 32'hFFFF_FFFF, NsTu * 5 / 8});
      cases.push_back('{"-999999999 ns over the boundary the addend crosses", 0, -999_999_999, 32'h0, NsTu * 5 / 8});
      cases.push_back('{"-999999999 ns + 0.99 ns just after a boundary", 0, -999_999_999, 32'hFFFF_FFFF,
                        SecondTu - NsTu});
      cases.push_back('{"-1 s + 999999999.99 ns", -1, 999_999_999, 32'hFFFF_FFFF, NsTu * 5 / 8});
      cases.push_back('{"+1 s - 999999999 ns", 1, -999_999_999, 32'h0, NsTu * 5 / 8});
      cases.push_back('{"+999999999 ns with the addend just short of the boundary", 0, 999_999_999, 32'h0,
                        AddendTu - 1});
      cases.push_back('{"10^9 ns, taken as a step of zero", 0, 1_000_000_000, 32'h0, NsTu * 5 / 8});
      cases.push_back('{"-10^9 ns, taken as a step of zero", 0, -1_000_000_000, 32'h0, NsTu * 5 / 8});
      reset_for_steps();
      setup = env.cycle_r + 100;
      foreach (cases[i]) begin
        longint place_setup = setup;
        longint place_effect, test_setup, test_effect;
        wide_time_t prior, target, place, value, expected;
        logic [31:0] data;
        bit err;

        // Place the time so that cycle J - 1 of the test step lies the given distance before a boundary.
        // The test step's registers are written only after the placing step has taken effect.
        place_effect = place_setup + 1 + 1 + StepDelay;
        test_setup = place_effect + 36;
        test_effect = test_setup + 1 + 1 + StepDelay;
        prior = spec_time(test_effect - 1);
        target = (prior / SecondTu + 1) * SecondTu - cases[i].before_boundary;
        if (target <= prior) target += SecondTu;
        place = target - prior;
        step_at(0, longint'(place / NsTu), 32'(place), place_setup, place_effect);
        time_at(place_effect, value, {cases[i].name, ", in J of the placing step"});
        step_at(cases[i].sec, cases[i].ns, cases[i].frac, test_setup, test_effect);

        // Compare the time around the test step with the independent calculation
        prior = spec_time(test_effect - 1);
        expected = prior + AddendTu + step_value(cases[i].sec, cases[i].ns, longint'(cases[i].frac));
        check(prior == target, $sformatf("%s: placed at %s, planned %s", cases[i].name, time_text(prior),
                                          time_text(target)));
        time_at(test_effect - 20, value, {cases[i].name, ", before the test step"});
        time_at(test_effect, value, {cases[i].name, ", in J of the test step"});
        check(value == expected, $sformatf("%s: T(J) %s, T(J - 1) + A + step is %s", cases[i].name,
                                           time_text(value), time_text(expected)));
        time_at(test_effect + 20, value, {cases[i].name, ", after the test step"});
        apb_at(0, RegStatus, 32'h0, test_effect + 40, data, err);
        check(!data[10], $sformatf("%s: STATUS.STEP_BUSY still 1 after J", cases[i].name));
        $display("[%0d] %s: T(J - 1) = %s, T(J) = %s", env.cycle, cases[i].name, time_text(prior),
                 time_text(expected));
        setup = test_effect + 64;
      end
    endtask

    // Launch k of a run whose first launch is at index first of the launch pins
    function longint launch_pos_of(int unsigned index);
      return env.launch_pin.rises[index] - longint'(env.ser_latency);
    endfunction

    // Trace of grid index k that starts after a given cycle
    function jd_trace trace_after(int unsigned k, longint unsigned after);
      foreach (env.sink.traces[i])
        if (env.sink.traces[i].pulse_index == 48'(k) && env.sink.traces[i].start_cycle >= after)
          return env.sink.traces[i];
      return null;
    endfunction

    // Run one launch through the model; a launch that the model refuses gives no expected content
    task model_launch(int unsigned index, jd_pulse_cfg cfg, output jd_expected exp, output real xr[],
                      output real xi[], output real yr[], output real yi[]);
      bit ovr[];
      bit stream_bad[];
      longint launch_pos = launch_pos_of(index);
      exp = null;
      if (!env.model.accepts_launch(cfg, env.cycle_r, launch_pos)) begin
        env.model.refuse_launch(cfg, env.cycle_r, launch_pos);
        return;
      end
      env.front.run(cfg, launch_pos, env.adc_log_start, env.adc_log_x, env.adc_log_y, xr, xi, yr, yi, ovr);
      exp = env.model.run_pulse(cfg, xr, xi, yr, yi, ovr, stream_bad);
    endtask

    // Records of the pulses launched from a given launch on, taken from the first write after that launch
    task records_from(int unsigned index, jd_pulse_cfg cfg, int unsigned pulses, output pulse_records_t recs[],
                      output tag_t tag_before);
      longint unsigned from = env.launch_pin.rises[index] / 8;
      arm_write = env.mem.wr_log.size();
      foreach (env.mem.wr_log[i])
        if (env.mem.wr_log[i].cycle >= from) begin
          arm_write = i;
          break;
        end
      collect_records(cfg, pulses, recs);
      tag_before = arm_write > 0 ? env.mem.wr_log[arm_write - 1].data[0][5:2] : '0;
      check(arm_write > 0 && recs[0].seen[0], $sformatf("no records before or after launch %0d", index));
    endtask

    // Disarm right after the next launch of a run, while that launch's window has not closed
    task disarm_after_launch(int unsigned k);
      wait_launch(k);
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      $display("[%0d] disarmed %0d cycles after launch %0d at the pin", env.cycle,
               longint'(env.cycle) - longint'(env.launch_pin.rises[arm_launch + k] / 8), k);
    endtask

    // Three runs: a first run, a run armed 30 us ahead right after the first run's last launch, and a run armed
    // the same way but stepped 25 us forward. The step brings the third run's first launch while the second
    // run's last window is still open, so the capture refuses it. With +nco_change the second run uses another
    // increment, 2^31 away from the others unless +nco_inc gives it. At 2^31 a load gives the same NCO phase in
    // whichever cycle it is made. At any other distance the cycle of the refused launch's load sets the phase of
    // every later pulse, which the record checks see.
    task test_step_open_window();
      localparam int unsigned Runs = 3;
      int unsigned launches[Runs] = '{3, 3, 4};
      int unsigned first[Runs];
      jd_pulse_cfg cfg_of_run[Runs];
      bit nco_change = $test$plusargs("nco_change");
      bit arm_tag_rule = $test$plusargs("arm_tag_rule");
      int unsigned changed_inc;
      longint t0_sec, t0_ns, sec, ns;
      longint unsigned at;
      int unsigned refused = 0, scored = 0, overlap_before, launch_before, last;
      longint unsigned stream_invalid = 0;
      logic [31:0] count, late, skipped, stale, rerr_bin, irq;
      jd_expected exp_of[];
      jd_trace trace_of_launch[];
      int unsigned align_of[];
      real keep_xr[][], keep_xi[][], keep_yr[][], keep_yi[][];
      pulse_records_t second_recs[], third_recs[];
      tag_t first_last_tag, second_last_tag, second_first_tag, third_tag;
      int unsigned bad;
      cfg_of_run[0] = base_cfg();
      cfg_of_run[0].win_offset = 40;
      cfg_of_run[0].win_length = 3200;
      cfg_of_run[1] = cfg_of_run[0].copy();
      if (!$value$plusargs("nco_inc=%h", changed_inc)) changed_inc = 32'hB000_0000;
      cfg_of_run[1].nco_inc = nco_change ? changed_inc : 32'h3000_0000;
      cfg_of_run[2] = cfg_of_run[0].copy();
      setup_scene(cfg_of_run[0], 1.0);
      reset_block(8);
      load_coefficients(0, cfg_of_run[0].gate_bins, 1400.0 * 16.0 / real'(cfg_of_run[0].gate_bins));
      write_latencies();
      write_shadow(cfg_of_run[0]);
      reg_write(RegCntLaunched, 0);

      // Run the three runs, each armed right after the last launch of the one before
      for (int run = 0; run < int'(Runs); run++) begin
        if (run > 0) reg_write(RegNcoInc, cfg_of_run[run].nco_inc);
        if (run == 2) begin
          for (int i = 0; i < 7; i++) reg_write(CounterRegs[i], 0);
          reg_write(RegCntWinOverlap, 0);
          reg_write(RegIrqStatus, 32'hFFFF_FFFF);
        end
        enable_and_arm(run == 0 ? 20000 : 30000, t0_sec, t0_ns);
        first[run] = arm_launch;
        if (run == 2) begin
          time_step(0, 25000);
          read_time(sec, ns, at);
        end
        if (run + 1 < int'(Runs)) disarm_after_launch(launches[run] - 1);
      end
      wait_launch(launches[Runs-1] - 1);
      reg_write(RegCmd, 32'h1 << CmdDisarm);
      wait_window_end(cfg_of_run[Runs-1]);
      drain();
      last = env.launch_pin.rises.size();
      check(last == first[Runs-1] + launches[Runs-1], $sformatf("%0d launches in the stepped run, expected %0d",
                                                               last - first[Runs-1], launches[Runs-1]));
      if (last != first[Runs-1] + launches[Runs-1]) return;
      for (int run = 1; run < int'(Runs); run++)
        $display("[%0d] first launch of run %0d %0d cycles after the last of run %0d", env.cycle, run,
                 (env.launch_pin.rises[first[run]] - env.launch_pin.rises[first[run] - 1]) / 8, run - 1);

      // Note every launch before any pulse is modelled, so that a pulse's last bins see the increment load of the
      // launch after it, then model every launch in launch order
      period_of.delete();
      overlap_before = env.model.win_overlap_events;
      launch_before = env.model.launch_events;
      for (int unsigned index = first[0]; index < last; index++)
        void'(env.model.accepts_launch(cfg_of_run[index >= first[2] ? 2 : index >= first[1] ? 1 : 0], env.cycle_r,
                                       launch_pos_of(index)));
      exp_of = new[last];
      trace_of_launch = new[last];
      align_of = new[last];
      keep_xr = new[last];
      keep_xi = new[last];
      keep_yr = new[last];
      keep_yi = new[last];
      for (int unsigned index = first[0]; index < last; index++) begin
        int run = index >= first[2] ? 2 : index >= first[1] ? 1 : 0;
        int unsigned k = index - first[run];
        if (index == first[run] && run > 0) env.model.rearm();
        model_launch(index, cfg_of_run[run], exp_of[index], keep_xr[index], keep_xi[index], keep_yr[index],
                     keep_yi[index]);
        trace_of_launch[index] = trace_after(k, longint'(env.launch_pin.rises[index] / 8));
        align_of[index] = env.front.align;
        if (exp_of[index] != null) begin
          if (env.front.tail_bins > 0)
            $display("[%0d] run %0d launch %0d: last %0d bins take samples after the increment change in cycle %0d",
                     env.cycle, run, k, env.front.tail_bins, env.front.tail_change - env.cycle_r);
          if (nco_change && index + 1 == first[2])
            check(env.front.tail_bins > 0, "the refused launch's increment change reaches no bin of the window before it");
          continue;
        end
        refused++;
        check(run == 2 && k == 0, $sformatf("run %0d launch %0d refused by the model", run, k));
        check(trace_of_launch[index] == null, $sformatf("run %0d launch %0d refused by the model has a trace", run, k));
        $display("[%0d] run %0d launch %0d: refused by the model, no trace", env.cycle, run, k);
      end
      check(refused == 1, $sformatf("the model refuses %0d launches, expected the stepped run's first only", refused));

      // Compare every trace with the model, and the stepped run's launch edges with its grid
      for (int unsigned index = first[0]; index < last; index++) begin
        int run = index >= first[2] ? 2 : index >= first[1] ? 1 : 0;
        int unsigned k = index - first[run];
        jd_expected exp = exp_of[index];
        jd_trace tr = trace_of_launch[index];
        if (exp == null) continue;
        stream_invalid += run == 2 ? exp.win_stream_invalid : 0;
        if (tr == null) begin
          check(0, $sformatf("run %0d launch %0d accepted by the model has no trace", run, k));
          continue;
        end
        env.sb.compare(tr, exp, k, align_of[index]);
        scored++;
        if (run == 2) check_launch(k, tr, cfg_of_run[run]);
        if (run == 2 && k == 1)
          check(exp.after_refused && tr.stream_invalid == cfg_of_run[run].win_length && tr.flags[3] == 1'b0,
                $sformatf("launch after the refused one: %0d streamer-invalidated bins, reinit flag %0d",
                          tr.stream_invalid, tr.flags[3]));
        $display("[%0d] run %0d launch %0d: %s", env.cycle, run, k, tr.describe());
      end
      check(scored == last - first[0] - refused,
            $sformatf("%0d traces compared with the model, expected every one of %0d accepted launches", scored,
                      last - first[0] - refused));

      // Records of the second and third runs against the model
      records_from(first[1], cfg_of_run[1], launches[1], second_recs, first_last_tag);
      records_from(first[2] + 1, cfg_of_run[2], launches[2] - 1, third_recs, second_last_tag);
      for (int run = 1; run < int'(Runs); run++) begin
        $display("[%0d] records of run %0d against the model", env.cycle, run);
        for (int unsigned index = first[run]; index < first[run] + launches[run]; index++) begin
          jd_expected exp = exp_of[index];
          bit stream_bad[];
          if (exp == null) continue;
          stream_bad = new[cfg_of_run[run].win_length];
          foreach (stream_bad[b]) stream_bad[b] = exp.after_refused;
          if (run == 1) check_records(index - first[run], second_recs, keep_xr[index], keep_xi[index], keep_yr[index],
                                      keep_yi[index], exp, stream_bad, bad);
          else check_records(index - first[run] - 1, third_recs, keep_xr[index], keep_xi[index], keep_yr[index],
                             keep_yi[index], exp, stream_bad, bad);
        end
      end

      // The refused launch takes one sequence number, so the tags skip one more than across the plain ARM
      second_first_tag = second_recs[0].rec[0].tag;
      third_tag = third_recs[0].rec[0].tag;
      $display("[%0d] tags: first run last %0d, second run first %0d, second run last %0d, after the refused launch %0d",
               env.cycle, first_last_tag, second_first_tag, second_last_tag, third_tag);
      check(tag_t'(third_tag - second_last_tag) == tag_t'(second_first_tag - first_last_tag + 1),
            $sformatf("tag %0d after the refused launch, %0d before it and %0d across a plain ARM", third_tag,
                      second_last_tag, tag_t'(second_first_tag - first_last_tag)));
      if (arm_tag_rule)
        check(tag_t'(second_first_tag - first_last_tag) == 1,
              $sformatf("ARM after launch: tag %0d follows %0d, but the sequence number counts launches",
                        second_first_tag, first_last_tag));

      // Counters against the model
      reg_read(RegCntWinOverlap, count);
      check(count == env.model.win_overlap_events - overlap_before,
            $sformatf("CNT_WIN_OVERLAP %0d, model %0d", count, env.model.win_overlap_events - overlap_before));
      reg_read(RegIrqStatus, irq);
      check(irq[26], $sformatf("IRQ_STATUS 0x%08h without WIN_OVERLAP", irq));
      reg_read(RegCntLaunched, count);
      check(count == env.model.launch_events - launch_before && count == last - first[0],
            $sformatf("CNT_LAUNCHED %0d, model %0d, launches at the pin %0d", count,
                      env.model.launch_events - launch_before, last - first[0]));
      reg_read(RegCntLate, late);
      reg_read(RegCntSkipped, skipped);
      reg_read(RegCntStale, stale);
      reg_read(RegCntRerrBin, rerr_bin);
      check(longint'(late) + longint'(skipped) + longint'(stale) + longint'(rerr_bin) == stream_invalid,
            $sformatf("late %0d, skipped %0d, stale %0d, R error %0d bins, model %0d streamer-invalidated", late,
                      skipped, stale, rerr_bin, stream_invalid));
      $display("step_open_window: %0d launches, %0d refused, %0d traces compared, CNT_WIN_OVERLAP %0d, stale %0d, skipped %0d",
               last - first[0], refused, scored, env.model.win_overlap_events - overlap_before, stale, skipped);
    endtask

    task run_step_test(string name);
      case (name)
        "step_after_reset": test_step_after_reset();
        "step_rollover": test_step_rollover();
        "step_open_window": test_step_open_window();
        default: check(0, {"unknown test ", name});
      endcase
    endtask
