// FFT engine testbench lane

module tb_pc_fft_lane
  import tb_pc_fft_pkg::*;
#(
    parameter string Name = "fwd1024",
    parameter int unsigned Length = 1024,
    parameter bit Inverse = 1'b0,
    parameter int unsigned InWidth = 15,
    parameter int unsigned OutWidth = 32,
    parameter int unsigned FracBits = 6,
    parameter int unsigned Latency = 1054,
    parameter int unsigned Seed = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam longint unsigned Watchdog = 4_000_000;

  logic rst_n = 1'b1;
  logic valid_i = 1'b0;
  logic first_i = 1'b0;
  logic signed [InWidth-1:0] re_i = '0;
  logic signed [InWidth-1:0] im_i = '0;
  logic valid_o;
  logic first_o;
  logic signed [OutWidth-1:0] re_o;
  logic signed [OutWidth-1:0] im_o;

  jd_pc_fft #(
      .Length  (Length),
      .Inverse (Inverse),
      .InWidth (InWidth),
      .OutWidth(OutWidth),
      .FracBits(FracBits)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_i),
      .first_i(first_i),
      .re_i   (re_i),
      .im_i   (im_i),
      .valid_o(valid_o),
      .first_o(first_o),
      .re_o   (re_o),
      .im_o   (im_o)
  );

  fft_shape shape;
  jd_bench_rng rng;
  fft_stimulus stimulus;
  fft_reference reference;
  fft_stats stats;
  fft_block blocks[$];
  fft_block pending[$];
  string test;
  int unsigned seed;
  int dump;
  longint unsigned cycle;
  int unsigned driven;
  int unsigned reset_block;
  bit reset_done;
  int unsigned dropped;

  // Output block being collected
  longint out_re[$];
  longint out_im[$];
  longint unsigned out_first_cycle;
  int unsigned out_left;

  initial begin
    done = 1'b0;
    errors = 0;
    cycle = 0;
    driven = 0;
    out_left = 0;
    reset_done = 1'b0;
    dropped = 0;
    reset_block = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    shape = new(Name, Length, Inverse, InWidth, OutWidth, FracBits, Latency);
    rng = new(longint'(seed) * 1000 + Seed);
    stimulus = new(shape, rng);
    reference = new(shape);
    stats = new();
    plan();
    open_dump();
    $display("[%s] test %s: %0d blocks, latency %0d, rounding bound %.4f", Name, test,
             blocks.size(), Latency, reference.rounding_bound);
  end

  // Gap before a block, drawn from the listed cases and random ones
  function automatic int unsigned draw_gap();
    case (rng.below(
        8
    ))
      0, 1: return 0;
      2: return 1;
      3: return 37;
      4: return 2000;
      5: return rng.below(Length + 8);
      default: return rng.below(64);
    endcase
  endfunction

  function automatic void plan();
    case (test)
      "impulse": begin
        // An impulse at every position of the input stream, mostly back to back
        for (int unsigned a = 0; a < Length; a++) begin
          int unsigned gap = (a % 7 == 6) ? 1 + rng.below(40) : 0;
          blocks.push_back(stimulus.impulse(shape.in_index(a), gap));
        end
      end
      "tone": begin
        real frequencies[$] = '{
            0.0,
            1.0,
            2.0,
            Length / 4,
            Length / 2,
            Length - 1,
            0.5,
            3.25,
            Length / 3 + 0.5
        };
        for (int k = 0; k < 6; k++) frequencies.push_back(real'(rng.below(Length)));
        for (int k = 0; k < 4; k++) frequencies.push_back(real'(rng.below(Length)) + rng.uniform());
        foreach (frequencies[k]) begin
          blocks.push_back(stimulus.tone(frequencies[k], draw_gap()));
        end
      end
      "random": begin
        for (int k = 0; k < 24; k++) begin
          blocks.push_back(stimulus.full_random(draw_gap()));
        end
      end
      "gaps": begin
        // Listed gaps, then the largest words, then a reset with blocks in flight
        int unsigned gaps[$] = '{
            0,
            0,
            0,
            1,
            37,
            2000,
            Length - 1,
            Length,
            Length + 1,
            Latency - Length,
            Latency,
            Latency + 1,
            2,
            3,
            0
        };
        foreach (gaps[k]) begin
          blocks.push_back(stimulus.full_random(gaps[k]));
        end
        blocks.push_back(stimulus.aligned(0, 0));
        blocks.push_back(stimulus.aligned(1, 0));
        blocks.push_back(stimulus.aligned(Length / 2 + 3, 0));
        blocks.push_back(stimulus.aligned(rng.below(Length), 1));
        blocks.push_back(stimulus.constant(1'b1, 1'b1, 0));
        blocks.push_back(stimulus.constant(1'b0, 1'b1, 37));
        reset_block = blocks.size() + 1;
        for (int k = 0; k < 6; k++) begin
          blocks.push_back(stimulus.full_random((k == 0) ? 0 : draw_gap()));
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $finish;
      end
    endcase
  endfunction

  function automatic void open_dump();
    string dir;
    if (!$value$plusargs("dump_dir=%s", dir)) dir = ".";
    void'($system({"mkdir -p ", dir}));
    dump = $fopen({dir, "/", Name, ".txt"}, "w");
    if (dump == 0) begin
      $display("ERROR [%s] cannot write %s/%s.txt", Name, dir, Name);
      errors++;
      return;
    end
    $fdisplay(dump, "engine %s %0d %0d %0d %0d %0d %0d", Name, Length, Inverse, InWidth, OutWidth,
              FracBits, Latency);
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR [%s] cycle %0d: %s", Name, cycle, what);
  endfunction

  // Compare a whole output block with the exact transform of its input
  function automatic void score(fft_block block);
    real exact_re[];
    real exact_im[];
    real bound = reference.bound(block);
    real scale = $pow(2.0, -real'(FracBits));
    int unsigned block_errors = 0;
    reference.transform(block, exact_re, exact_im);
    for (int unsigned a = 0; a < Length; a++) begin
      int unsigned k = shape.out_index(a);
      real error_re = real'(out_re[a]) * scale - exact_re[k];
      real error_im = real'(out_im[a]) * scale - exact_im[k];
      stats.add(error_re, bound);
      stats.add(error_im, bound);
      if ((error_re > bound || error_re < -bound || error_im > bound || error_im < -bound)
          && block_errors < 4) begin
        block_errors++;
        fail($sformatf(
             "block %0d (%s) element %0d: got (%0d, %0d), exact (%.3f, %.3f), bound %.3f",
             stats.blocks,
             block.kind,
             a,
             out_re[a],
             out_im[a],
             exact_re[k] / scale,
             exact_im[k] / scale,
             bound / scale
             ));
      end
    end
    if (dump != 0) begin
      $fdisplay(dump, "block %0d %s %0d %0d %0d", stats.blocks, block.kind, block.gap,
                block.first_cycle, out_first_cycle);
      for (int unsigned a = 0; a < Length; a++) begin
        int unsigned n = shape.in_index(a);
        $fdisplay(dump, "%0d %0d %0d %0d", block.re[n], block.im[n], out_re[a], out_im[a]);
      end
    end
    stats.blocks++;
  endfunction

  // Check the framing of the outputs and collect the blocks
  task automatic monitor();
    if (!rst_n) begin
      if (valid_o || first_o) fail("output during reset");
      return;
    end
    if (first_o) begin
      if (out_left != 0) fail("first_o inside a block");
      if (pending.size() == 0) begin
        fail("first_o without a block in flight");
      end else if (cycle != pending[0].first_cycle + Latency) begin
        fail($sformatf(
             "first_o after %0d cycles, expected %0d", cycle - pending[0].first_cycle, Latency));
      end
      out_re.delete();
      out_im.delete();
      out_first_cycle = cycle;
      out_left = Length;
    end
    if (valid_o != (out_left != 0)) begin
      fail($sformatf("valid_o %0b with %0d elements of the block left", valid_o, out_left));
    end
    if (out_left != 0) begin
      out_re.push_back(longint'(re_o));
      out_im.push_back(longint'(im_o));
      out_left--;
      if (out_left == 0 && pending.size() > 0) begin
        score(pending.pop_front());
      end
    end
  endtask

  // Reset with a block entering and others inside the engine
  task automatic reset_in_flight();
    fft_block cut = stimulus.full_random(0);
    for (int unsigned a = 0; a < Length / 2; a++) begin
      @(negedge clk);
      cycle++;
      monitor();
      drive_valid(cut, a);
    end
    rst_n   = 1'b0;
    valid_i = 1'b0;
    first_i = 1'b0;
    dropped = pending.size();
    pending.delete();
    out_left = 0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      monitor();
    end
    rst_n = 1'b1;
    reset_done = 1'b1;
    $display("[%s] cycle %0d: reset with %0d blocks in flight", Name, cycle, dropped);
  endtask

  function automatic void drive_valid(fft_block block, int unsigned a);
    int unsigned n = shape.in_index(a);
    valid_i = 1'b1;
    first_i = (a == 0);
    re_i = InWidth'(block.re[n]);
    im_i = InWidth'(block.im[n]);
  endfunction

  function automatic void drive_gap();
    valid_i = 1'b0;
    first_i = 1'b0;
    re_i = InWidth'(rng.next64());
    im_i = InWidth'(rng.next64());
  endfunction

  // Drive every block, then wait for the last output
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    foreach (blocks[b]) begin
      if (b == reset_block && reset_block != 0) begin
        reset_in_flight();
      end
      for (int unsigned g = 0; g < blocks[b].gap + Length; g++) begin
        @(negedge clk);
        cycle++;
        monitor();
        if (g < blocks[b].gap) begin
          drive_gap();
        end else begin
          if (g == blocks[b].gap) begin
            // The first element is sampled at the next rising edge
            blocks[b].first_cycle = cycle;
            pending.push_back(blocks[b]);
          end
          drive_valid(blocks[b], g - blocks[b].gap);
        end
      end
      driven++;
      if (driven % 64 == 0) begin
        $display("[%s] cycle %0d: %0d blocks driven, %0d checked, %0d errors", Name, cycle, driven,
                 stats.blocks, errors);
      end
    end
    while (pending.size() > 0 && cycle < Watchdog) begin
      @(negedge clk);
      cycle++;
      monitor();
      drive_gap();
    end
    repeat (2 * Length) begin
      @(negedge clk);
      cycle++;
      monitor();
      drive_gap();
    end
    if (pending.size() > 0) fail($sformatf("%0d blocks never left", pending.size()));
    if (stats.blocks + dropped != blocks.size()) begin
      fail($sformatf(
           "%0d blocks checked and %0d dropped of %0d", stats.blocks, dropped, blocks.size()));
    end
    if (reset_block != 0 && !reset_done) fail("reset not reached");
    if (reset_block != 0 && dropped == 0) fail("no block in flight at the reset");
    $display(
        "[%s] %0d blocks checked, error %.5f peak, %.5f RMS, %.3f of the bound at most, bound %.4f",
        Name, stats.blocks, stats.error_max, stats.rms(), stats.ratio_max, stats.bound_min);
    if (dump != 0) $fclose(dump);
    done = 1'b1;
  end

endmodule
