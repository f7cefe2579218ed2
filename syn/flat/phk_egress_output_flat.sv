module phk_egress_output_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          port_enable,
    input  logic          [  STALL_W-1:0] stall_limit,
    input  logic                          read_valid,
    input  logic                          read_last,
    input  logic                          read_error,
    input  logic          [   NODE_W-1:0] read_src,
    input  logic          [  CLASS_W-1:0] read_cls,
    input  payload_code_t                 read_data,
    output logic                          beat_room,
    input  logic                          bypass_capture,
    input  beat_t                         bypass_beat,
    input  logic                          bypass_valid,
    input  logic                          store_idle,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic          [   DATA_W-1:0] m_axis_tdata,
    output logic          [   KEEP_W-1:0] m_axis_tkeep,
    output logic                          m_axis_tlast,
    output logic          [M_TUSER_W-1:0] m_axis_tuser,
    output logic                          discard,
    output logic                          output_idle,
    output logic                          tx_flit,
    output logic                          tx_packet,
    output logic                          tx_error_packet,
    output logic          [          1:0] beat_dropped,
    output logic                          stall_event,
    output logic                          ecc_corrected,
    output logic                          ecc_uncorrected,
    output logic          [ DETAIL_W-1:0] detail,
    output logic          [ DETAIL_W-1:0] drop_detail
);

  phk_egress_read_if read ();
  phk_axis_if #(.USER_W(M_TUSER_W)) m_axis ();
  phk_egress_port_if port ();

  assign port.bypass_capture = bypass_capture;
  assign port.bypass_beat = bypass_beat;
  assign port.bypass_valid = bypass_valid;
  assign output_idle = port.idle;
  assign tx_flit = port.flit;

  assign read.valid = read_valid;
  assign read.last = read_last;
  assign read.error = read_error;
  assign read.src = read_src;
  assign read.cls = read_cls;
  assign read.data = read_data;
  assign read.store_idle = store_idle;
  assign beat_room = read.room;
  assign discard = read.discard;

  assign m_axis_tvalid = m_axis.tvalid;
  assign m_axis.tready = m_axis_tready;
  assign m_axis_tdata = m_axis.tdata;
  assign m_axis_tkeep = m_axis.tkeep;
  assign m_axis_tlast = m_axis.tlast;
  assign m_axis_tuser = m_axis.tuser;

  phk_egress_output u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_enable    (port_enable),
      .stall_limit    (stall_limit),
      .read           (read),
      .port           (port),
      .m_axis         (m_axis),
      .tx_packet      (tx_packet),
      .tx_error_packet(tx_error_packet),
      .beat_dropped   (beat_dropped),
      .stall_event    (stall_event),
      .ecc_corrected  (ecc_corrected),
      .ecc_uncorrected(ecc_uncorrected),
      .detail         (detail),
      .drop_detail    (drop_detail)
  );

endmodule
