module phk_csr_cover
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input err_evt_t [        NODES-1:0] first_in,
    input logic                         status_write,
    input logic     [NUM_ERR_KINDS-1:0] status_clear,
    input logic     [NUM_ERR_KINDS-1:0] seen_any,
    input logic                         log_write,
    input logic                         log_report,
    input logic                         flow_reset_partial
);

  logic [NODES-1:0] reporting;

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      reporting[node] = first_in[node].valid;
    end
  end

  several_tiles_report :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(reporting) > 1);

  status_set_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      status_write && ((status_clear & seen_any) != '0));

  log_clear_meets_report :
  cover property (@(posedge clk) disable iff (!rst_n) log_write && log_report);

  flow_reset_by_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) flow_reset_partial);

endmodule

bind phk_csr phk_csr_cover #(
    .NODES(NODES)
) u_csr_cover (
    .clk(clk),
    .rst_n(rst_n),
    .first_in(first_in),
    .status_write(write_enable && (word_address == REG_IRQ_STATUS)),
    .status_clear(NUM_ERR_KINDS'(apb.pwdata & {{8{apb.pstrb[3]}},
                                               {8{apb.pstrb[2]}},
                                               {8{apb.pstrb[1]}},
                                               {8{apb.pstrb[0]}}})),
    .seen_any(seen_any),
    .log_write(write_enable && (word_address == REG_ERR_LOG0)),
    .log_report(first_event.valid),
    .flow_reset_partial(write_enable && (word_address == REG_FLOW_RESET) && (apb.pstrb != 4'hF))
);
