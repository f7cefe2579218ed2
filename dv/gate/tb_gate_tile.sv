`timescale 1ns / 10ps

// Icarus needs about 1.6 GB per tile netlist, so the reset check runs on one tile of the
// 4x4 build and the bench stands in for its neighbours, the line card and the register
// block. What the neighbours and the register block drive is X until the reset edge,
// as it would be in the fabric.
module tb_gate_tile;

  localparam int NODE = 5;
  localparam int NEIGHBOURS = 4;
  localparam int VC_W = 3;
  localparam int FLIT_W = 407;
  localparam int ACK_W = 18;
  localparam int DATA_W = 256;
  localparam int KEEP_W = 32;
  localparam int S_TUSER_W = 25;
  localparam int M_TUSER_W = 12;
  localparam int CFG_W = 160;
  localparam int COUNTER_W = 32;
  localparam int ERR_KINDS = 17;
  localparam int ERR_EVENT_W = 22;
  localparam int WATCH_CYCLES = 64;
  // the tile's own reset registers, between its rst_n and its units
  localparam int TILE_RESET_STAGES = 1;
  localparam int OUTPUTS = 10;

  // register block reset values of the 4x4 build
  localparam logic [CFG_W-1:0] CFG_RESET = {
    1'b0, 64'hffff, {4{8'd4}}, 8'd64, 12'd64, 20'd4096, 8'd16, 15'd0
  };

  logic                         clk;
  logic                         rst_n;
  logic [       NEIGHBOURS-1:0] link_in_valid;
  logic [  NEIGHBOURS*VC_W-1:0] link_in_vc;
  logic [NEIGHBOURS*FLIT_W-1:0] link_in_flit;
  logic [       NEIGHBOURS-1:0] link_in_credit_valid;
  logic [  NEIGHBOURS*VC_W-1:0] link_in_credit_vc;
  logic [       NEIGHBOURS-1:0] link_out_valid;
  logic [  NEIGHBOURS*VC_W-1:0] link_out_vc;
  logic [NEIGHBOURS*FLIT_W-1:0] link_out_flit;
  logic [       NEIGHBOURS-1:0] link_out_credit_valid;
  logic [  NEIGHBOURS*VC_W-1:0] link_out_credit_vc;
  logic [       NEIGHBOURS-1:0] ack_in_valid;
  logic [ NEIGHBOURS*ACK_W-1:0] ack_in_msg;
  logic [       NEIGHBOURS-1:0] ack_in_ready;
  logic [       NEIGHBOURS-1:0] ack_out_valid;
  logic [ NEIGHBOURS*ACK_W-1:0] ack_out_msg;
  logic [       NEIGHBOURS-1:0] ack_out_ready;
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic [           DATA_W-1:0] s_axis_tdata;
  logic [           KEEP_W-1:0] s_axis_tkeep;
  logic                         s_axis_tlast;
  logic [        S_TUSER_W-1:0] s_axis_tuser;
  logic                         m_axis_tvalid;
  logic                         m_axis_tready;
  logic [           DATA_W-1:0] m_axis_tdata;
  logic [           KEEP_W-1:0] m_axis_tkeep;
  logic                         m_axis_tlast;
  logic [        M_TUSER_W-1:0] m_axis_tuser;
  logic [            CFG_W-1:0] csr_cfg;
  logic                         csr_counters_clear;
  logic                         csr_rd_valid;
  logic [                  4:0] csr_rd_index;
  logic                         csr_rd_ack;
  logic [        COUNTER_W-1:0] csr_rd_data;
  logic [        ERR_KINDS-1:0] csr_err_seen;
  logic [      ERR_EVENT_W-1:0] csr_err_first;

  phk_node dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .node_id              (6'(NODE)),
      .link_in_valid        (link_in_valid),
      .link_in_vc           (link_in_vc),
      .link_in_flit         (link_in_flit),
      .link_in_credit_valid (link_in_credit_valid),
      .link_in_credit_vc    (link_in_credit_vc),
      .link_out_valid       (link_out_valid),
      .link_out_vc          (link_out_vc),
      .link_out_flit        (link_out_flit),
      .link_out_credit_valid(link_out_credit_valid),
      .link_out_credit_vc   (link_out_credit_vc),
      .ack_in_valid         (ack_in_valid),
      .ack_in_msg           (ack_in_msg),
      .ack_in_ready         (ack_in_ready),
      .ack_out_valid        (ack_out_valid),
      .ack_out_msg          (ack_out_msg),
      .ack_out_ready        (ack_out_ready),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tkeep         (s_axis_tkeep),
      .s_axis_tlast         (s_axis_tlast),
      .s_axis_tuser         (s_axis_tuser),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tkeep         (m_axis_tkeep),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .csr_cfg              (csr_cfg),
      .csr_counters_clear   (csr_counters_clear),
      .csr_rd_valid         (csr_rd_valid),
      .csr_rd_index         (csr_rd_index),
      .csr_rd_ack           (csr_rd_ack),
      .csr_rd_data          (csr_rd_data),
      .csr_err_seen         (csr_err_seen),
      .csr_err_first        (csr_err_first)
  );

  int reset_cycles;
  int cycle;
  int errors;
  string output_name[OUTPUTS] = '{
      "s_axis_tready",
      "m_axis_tvalid",
      "m_axis_tlast",
      "link_in_credit_valid",
      "link_out_valid",
      "ack_in_ready",
      "ack_out_valid",
      "csr_rd_ack",
      "csr_err_seen",
      "csr_err_first.valid"
  };
  logic [15:0] idle_value[OUTPUTS] = '{
      16'h1,
      16'h0,
      16'h0,
      16'h0,
      16'h0,
      16'hf,
      16'h0,
      16'h0,
      16'h0,
      16'h0
  };
  int unknown_cycles[OUTPUTS];
  int wrong_cycles[OUTPUTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic drive_neighbours(logic known);
    if (known) begin
      {link_in_valid, link_in_vc, link_in_flit} = '0;
      {link_out_credit_valid, link_out_credit_vc} = '0;
      {ack_in_valid, ack_in_msg} = '0;
      ack_out_ready = '1;
      csr_cfg = CFG_RESET;
      {csr_counters_clear, csr_rd_valid, csr_rd_index} = '0;
    end else begin
      {link_in_valid, link_in_vc, link_in_flit} = 'x;
      {link_out_credit_valid, link_out_credit_vc} = 'x;
      {ack_in_valid, ack_in_msg} = 'x;
      ack_out_ready = 'x;
      csr_cfg = 'x;
      {csr_counters_clear, csr_rd_valid, csr_rd_index} = 'x;
    end
  endtask

  function automatic logic [15:0] output_value(int index);
    case (index)
      0: return 16'(s_axis_tready);
      1: return 16'(m_axis_tvalid);
      2: return 16'(m_axis_tlast);
      3: return 16'(link_in_credit_valid);
      4: return 16'(link_out_valid);
      5: return 16'(ack_in_ready);
      6: return 16'(ack_out_valid);
      7: return 16'(csr_rd_ack);
      8: return 16'(|csr_err_seen);
      default: return 16'(csr_err_first[ERR_EVENT_W-1]);
    endcase
  endfunction

  // outputs must be known and idle, as tile_reset_model.v gives them to the fabric check
  task automatic check_outputs();
    for (int index = 0; index < OUTPUTS; index++) begin
      logic [15:0] value;
      value = output_value(index);
      if ((^value) === 1'bx) begin
        if (unknown_cycles[index] == 0)
          $display("cycle %0d: %s unknown", cycle, output_name[index]);
        unknown_cycles[index]++;
      end else if (value !== idle_value[index]) begin
        if (wrong_cycles[index] == 0)
          $display(
              "cycle %0d: %s is %h, idle is %h", cycle, output_name[index], value, idle_value[index]
          );
        wrong_cycles[index]++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    errors = 0;

    // line-card inputs are known from time zero, every register and RAM word starts at X
    rst_n = 1'b0;
    {s_axis_tvalid, s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser} = '0;
    m_axis_tready = 1'b1;
    drive_neighbours(1'b0);

    repeat (reset_cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    drive_neighbours(1'b1);

    // the units are reset TILE_RESET_STAGES edges after the tile's rst_n
    repeat (TILE_RESET_STAGES) @(posedge clk);
    #1;

    // sample at the falling edge, where every output has settled
    for (cycle = 1; cycle <= WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();
    end

    for (int index = 0; index < OUTPUTS; index++) begin
      if (unknown_cycles[index] > 0 || wrong_cycles[index] > 0) begin
        $display("%s unknown in %0d and not idle in %0d of %0d cycles", output_name[index],
                 unknown_cycles[index], wrong_cycles[index], WATCH_CYCLES);
        errors++;
      end
    end
    $display(
        "gate tile_reset: %s, %0d of %0d outputs unknown or not idle in %0d cycles after reset",
        errors ? "FAIL" : "PASS", errors, OUTPUTS, WATCH_CYCLES);
    $finish;
  end

endmodule
