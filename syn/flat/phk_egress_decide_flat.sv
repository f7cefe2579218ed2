module phk_egress_decide_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter  int unsigned NODES    = 16,
    parameter  int unsigned DESCS    = DESCRIPTORS,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned FLOW_W   = $clog2(NODES * NUM_CLASSES)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic           [   NODE_W-1:0]        node_id,
    input  logic                                  flow_reset_valid,
    input  logic           [   FLOW_W-1:0]        flow_reset_flow,
    input  logic           [  NUM_VCS-1:0]        front_valid,
    input  landing_entry_t [  NUM_VCS-1:0]        front,
    input  logic           [  NUM_VCS-1:0]        second_valid,
    input  landing_entry_t [  NUM_VCS-1:0]        second,
    input  logic           [  NUM_VCS-1:0]        third_valid,
    input  landing_entry_t [  NUM_VCS-1:0]        third,
    input  logic                                  arrival_head,
    input  logic           [     VC_W-1:0]        arrival_vc,
    input  landing_entry_t                        arrival,
    output logic                                  admit_valid,
    output logic           [     VC_W-1:0]        admit_vc,
    output logic           [   DESC_W-1:0]        admit_desc,
    output logic                                  admit_store,
    input  logic           [  NUM_VCS-1:0]        vc_idle,
    input  logic           [  NUM_VCS-1:0]        vc_lookahead,
    input  logic           [  NUM_VCS-1:0]        vc_leaving,
    output logic                                  init_valid,
    output logic           [   DESC_W-1:0]        init_desc,
    output logic           [   PAGE_W-1:0]        init_pages,
    output logic           [   NODE_W-1:0]        init_src,
    output logic           [  CLASS_W-1:0]        init_cls,
    output logic           [          1:0]        ready_append,
    output logic           [          1:0][CLASS_W-1:0] ready_append_cls,
    output ready_entry_t   [          1:0]        ready_entry,
    input  logic                                  retire_valid,
    input  logic           [   DESC_W-1:0]        retire_desc,
    output logic                                  bypass_capture,
    output logic                                  bypass_valid,
    input  logic                                  output_idle,
    input  logic                                  discard,
    input  logic                                  grant_valid,
    input  space_msg_t                            grant_msg,
    output logic                                  grant_taken,
    input  logic                                  wanted,
    input  logic           [ SOURCE_W-1:0]        chosen_source,
    output logic                                  wanted_sent,
    output logic           [ SOURCE_W-1:0]        wanted_source,
    output logic                                  space_out_valid,
    input  logic                                  space_out_ready,
    output space_msg_t                            space_out_msg,
    output logic                                  retired,
    output logic                                  retired_fenced,
    output logic                                  protocol_error,
    output logic           [ DETAIL_W-1:0]        detail,
    output logic           [          1:0]        expected_corrected,
    output logic           [          1:0]        expected_double,
    output logic                                  fence_start
);

  phk_egress_heads_if heads ();
  phk_egress_admit_if admit ();
  phk_egress_init_if init ();
  phk_egress_ready_if ready ();
  phk_egress_retire_if retire ();
  phk_egress_port_if port ();
  phk_space_if space_out ();

  assign heads.front_valid = front_valid;
  assign heads.front = front;
  assign heads.second_valid = second_valid;
  assign heads.second = second;
  assign heads.third_valid = third_valid;
  assign heads.third = third;
  assign heads.arrival_head = arrival_head;
  assign heads.arrival_vc = arrival_vc;
  assign heads.arrival = arrival;

  assign admit_valid = admit.valid;
  assign admit_vc = admit.vc;
  assign admit_desc = admit.desc;
  assign admit_store = admit.store;
  assign admit.vc_idle = vc_idle;
  assign admit.vc_lookahead = vc_lookahead;
  assign admit.vc_leaving = vc_leaving;

  assign init_valid = init.valid;
  assign init_desc = init.desc;
  assign init_pages = init.pages;
  assign init_src = init.src;
  assign init_cls = init.cls;

  assign ready_append = ready.append;
  assign ready_append_cls = ready.append_cls;
  assign ready_entry = ready.entry;

  assign retire.valid = retire_valid;
  assign retire.desc = retire_desc;

  assign bypass_capture = port.bypass_capture;
  assign bypass_valid = port.bypass_valid;
  assign port.idle = output_idle;
  assign port.discard = discard;

  assign space_out_valid = space_out.valid;
  assign space_out.ready = space_out_ready;
  assign space_out_msg = space_out.msg;

  phk_egress_decide #(
      .NODES(NODES),
      .DESCS(DESCS)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_id           (node_id),
      .flow_reset_valid  (flow_reset_valid),
      .flow_reset_flow   (flow_reset_flow),
      .heads             (heads),
      .admit             (admit),
      .init              (init),
      .ready             (ready),
      .retire            (retire),
      .port              (port),
      .grant_valid       (grant_valid),
      .grant_msg         (grant_msg),
      .grant_taken       (grant_taken),
      .wanted            (wanted),
      .chosen_source     (chosen_source),
      .wanted_sent       (wanted_sent),
      .wanted_source     (wanted_source),
      .space_out         (space_out),
      .retired           (retired),
      .retired_fenced    (retired_fenced),
      .protocol_error    (protocol_error),
      .detail            (detail),
      .expected_corrected(expected_corrected),
      .expected_double   (expected_double),
      .fence_start       (fence_start)
  );

endmodule
