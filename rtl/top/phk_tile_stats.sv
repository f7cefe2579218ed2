module phk_tile_stats
  import phk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
          phk_stat_if.node                 ingress_stat,
          phk_stat_if.node                 admit_stat,
          phk_stat_if.node                 router_stat,
          phk_stat_if.node                 egress_stat,
    input logic            [MAX_NODES-1:0] admit_drained,
          phk_csr_if.node                  csr
);

  localparam int unsigned SUM_W = INC_W + 2;

  logic     [ NUM_COUNTERS-1:0][COUNTER_W-1:0] counters;
  logic     [ NUM_COUNTERS-1:0][    SUM_W-1:0] increment;
  logic                                        clear;
  logic                                        read_valid;
  logic     [COUNTER_IDX_W-1:0]                read_index;
  err_evt_t                                    first;

  // entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear <= 1'b0;
      read_valid <= 1'b0;
      read_index <= '0;
    end else begin
      clear <= csr.counters_clear;
      read_valid <= csr.rd_valid;
      read_index <= csr.rd_index;
    end
  end

  // increments of the four units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        increment[index] <= SUM_W'(ingress_stat.inc[index]) + SUM_W'(admit_stat.inc[index]) +
            SUM_W'(router_stat.inc[index]) + SUM_W'(egress_stat.inc[index]);
      end
    end
  end

  // increments that meet a clear are kept, so the counter restarts from them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (clear) begin
          counters[index] <= COUNTER_W'(increment[index]);
        end else begin
          counters[index] <= counters[index] + COUNTER_W'(increment[index]);
        end
      end
    end
  end

  // counter and drain status read
  logic [COUNTER_W-1:0] read_value;

  always_comb begin
    unique case (read_index)
      READ_DRAINED_LO: read_value = admit_drained[31:0];
      READ_DRAINED_HI: read_value = admit_drained[63:32];
      default: read_value = counters[read_index[$clog2(NUM_COUNTERS)-1:0]];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rd_ack  <= 1'b0;
      csr.rd_data <= '0;
    end else begin
      csr.rd_ack  <= read_valid;
      csr.rd_data <= read_valid ? read_value : '0;
    end
  end

  // Every unit gives its lowest kind, so the lowest kind of the tile wins, except that the
  // start of a fence goes first so that the log names the flow. Between equal ranks the order
  // is ingress, admission, router, egress.
  function automatic int unsigned rank(err_kind_e kind, logic start);
    return (kind == ERR_FLOW_FENCED && start) ? 0 : int'(kind) + 1;
  endfunction

  always_comb begin
    first = egress_stat.err;
    if (router_stat.err.valid && (!first.valid ||
        rank(router_stat.err.kind, router_stat.err.detail[3]) <= rank(first.kind, first.detail[3])))
      first = router_stat.err;
    if (admit_stat.err.valid && (!first.valid ||
        rank(admit_stat.err.kind, admit_stat.err.detail[3]) <= rank(first.kind, first.detail[3])))
      first = admit_stat.err;
    if (ingress_stat.err.valid && (!first.valid ||
        rank(ingress_stat.err.kind, ingress_stat.err.detail[3]) <= rank(first.kind, first.detail[3])))
      first = ingress_stat.err;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.err_seen  <= '0;
      csr.err_first <= '0;
    end else begin
      csr.err_seen <= ingress_stat.err_seen | admit_stat.err_seen | router_stat.err_seen |
          egress_stat.err_seen;
      csr.err_first <= first;
    end
  end

endmodule
