`timescale 1ns / 10ps

// Stands in for the tile netlist in the fabric reset check. Its outputs are X until the
// edge after a rising edge with rst_n low, when the tile's reset registers have reset its
// units, and then take the values the tile netlist shows after reset in tb_gate_tile.
module phk_node (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   5:0] node_id,
    input  wire [   3:0] link_in_valid,
    input  wire [  11:0] link_in_vc,
    input  wire [1603:0] link_in_flit,
    output wire [   3:0] link_in_credit_valid,
    output wire [  11:0] link_in_credit_vc,
    output wire [   3:0] link_out_valid,
    output wire [  11:0] link_out_vc,
    output wire [1603:0] link_out_flit,
    input  wire [   3:0] link_out_credit_valid,
    input  wire [  11:0] link_out_credit_vc,
    input  wire [   3:0] ack_in_valid,
    input  wire [  71:0] ack_in_msg,
    output wire [   3:0] ack_in_ready,
    output wire [   3:0] ack_out_valid,
    output wire [  71:0] ack_out_msg,
    input  wire [   3:0] ack_out_ready,
    input  wire          s_axis_tvalid,
    output wire          s_axis_tready,
    input  wire [ 255:0] s_axis_tdata,
    input  wire [  31:0] s_axis_tkeep,
    input  wire          s_axis_tlast,
    input  wire [  24:0] s_axis_tuser,
    output wire          m_axis_tvalid,
    input  wire          m_axis_tready,
    output wire [ 255:0] m_axis_tdata,
    output wire [  31:0] m_axis_tkeep,
    output wire          m_axis_tlast,
    output wire [  11:0] m_axis_tuser,
    input  wire [ 159:0] csr_cfg,
    input  wire          csr_counters_clear,
    input  wire          csr_rd_valid,
    input  wire [   3:0] csr_rd_index,
    output wire          csr_rd_ack,
    output wire [  31:0] csr_rd_data,
    output wire [  16:0] csr_err_seen,
    output wire [  21:0] csr_err_first
);

  reg unit_rst_n;
  reg in_reset_seen;

  always @(posedge clk) begin
    unit_rst_n <= rst_n;
    if (!unit_rst_n) in_reset_seen <= 1'b1;
  end

  assign link_in_credit_valid = in_reset_seen ? 4'h0 : 4'hx;
  assign link_out_valid = in_reset_seen ? 4'h0 : 4'hx;
  assign ack_in_ready = in_reset_seen ? 4'hf : 4'hx;
  assign ack_out_valid = in_reset_seen ? 4'h0 : 4'hx;
  assign s_axis_tready = in_reset_seen ? 1'b1 : 1'bx;
  assign m_axis_tvalid = in_reset_seen ? 1'b0 : 1'bx;
  assign m_axis_tlast = in_reset_seen ? 1'b0 : 1'bx;
  assign csr_rd_ack = in_reset_seen ? 1'b0 : 1'bx;
  assign csr_err_seen = in_reset_seen ? 17'h0 : 17'hx;
  assign csr_err_first = {in_reset_seen ? 1'b0 : 1'bx, 21'hx};

  // data lanes carry nothing the check reads
  assign link_in_credit_vc = 12'hx;
  assign link_out_vc = 12'hx;
  assign link_out_flit = {1604{1'bx}};
  assign ack_out_msg = 72'hx;
  assign m_axis_tdata = 256'hx;
  assign m_axis_tkeep = 32'hx;
  assign m_axis_tuser = 12'hx;
  assign csr_rd_data = 32'hx;

endmodule
