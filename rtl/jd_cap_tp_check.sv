// Converter test-pattern checker

module jd_cap_tp_check
  import jd_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                enable_i,
    input  logic                                prbs_i,
    input  logic                                clear_i,
    input  logic [  AdcLanes-1:0][AdcWidth-1:0] codes_i,
    output logic                                locked_o,
    output logic [CountWidth-1:0]               count_o,
    output logic                                error_o
);

  localparam int unsigned RunWidth = 3;
  localparam logic [RunWidth-1:0] LockRun = 3'd7;
  localparam logic [RunWidth-1:0] LossRun = 3'd3;

  logic prbs_q;
  logic locked_q;
  logic [RunWidth-1:0] run_q;
  logic [AdcWidth-1:0] history_q[AdcLanes];
  logic [AdcWidth-1:0] predict[AdcLanes];
  logic [AdcWidth-1:0] basis;
  logic [AdcLanes-1:0] miss;
  logic restart;
  logic [AdcLanes-1:0] error_q;
  logic [CountWidth-1:0] count_q;
  logic error_event_q;
  logic [1:0] added;
  logic [CountWidth:0] total;

  function automatic logic [AdcWidth-1:0] next_code(logic [AdcWidth-1:0] last, logic earlier_lsb,
                                                    logic prbs);
    if (prbs) begin
      return {last[AdcWidth-1] ^ earlier_lsb, last[AdcWidth-2:0] ^ last[AdcWidth-1:1]};
    end
    return last + 1'b1;
  endfunction

  // Predict lane 0 from the last cycle and lane 1 from lane 0
  assign predict[0] = next_code(history_q[1], history_q[0][0], prbs_i);
  assign basis = locked_q ? predict[0] : codes_i[0];
  assign predict[1] = next_code(basis, history_q[1][0], prbs_i);
  assign miss[0] = codes_i[0] != predict[0];
  assign miss[1] = codes_i[1] != predict[1];
  assign restart = !enable_i || (prbs_i != prbs_q);

  // Lock after 8 clean cycles, unlock after 4 cycles with both codes wrong
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prbs_q <= 1'b0;
      locked_q <= 1'b0;
      run_q <= '0;
      history_q[0] <= '0;
      history_q[1] <= '0;
    end else begin
      prbs_q <= prbs_i;
      history_q[0] <= locked_q ? predict[0] : codes_i[0];
      history_q[1] <= locked_q ? predict[1] : codes_i[1];
      if (restart) begin
        locked_q <= 1'b0;
        run_q <= '0;
      end else if (!locked_q) begin
        if (miss == '0) begin
          run_q <= (run_q == LockRun) ? '0 : run_q + 1'b1;
          locked_q <= (run_q == LockRun);
        end else begin
          run_q <= '0;
        end
      end else begin
        if (miss == '1) begin
          run_q <= (run_q == LossRun) ? '0 : run_q + 1'b1;
          locked_q <= (run_q != LossRun);
        end else begin
          run_q <= '0;
        end
      end
    end
  end

  // Count the misses seen while locked
  assign added = {error_q[0] && error_q[1], error_q[0] ^ error_q[1]};
  assign total = {1'b0, count_q} + (CountWidth + 1)'(added);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      count_q <= '0;
      error_event_q <= 1'b0;
    end else begin
      error_q <= (locked_q && !restart) ? miss : '0;
      error_event_q <= |error_q;
      if (clear_i) begin
        count_q <= '0;
      end else if (total[CountWidth]) begin
        count_q <= '1;
      end else begin
        count_q <= total[CountWidth-1:0];
      end
    end
  end

  assign locked_o = locked_q;
  assign count_o  = count_q;
  assign error_o  = error_event_q;

endmodule
