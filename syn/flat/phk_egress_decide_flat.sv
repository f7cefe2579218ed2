module phk_egress_decide_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter  int unsigned NODES         = 16,
    localparam int unsigned FLOW_W        = $clog2(NODES * NUM_CLASSES),
    localparam int unsigned READY_COUNT_W = $clog2(READY_DEPTH + 1)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic           [       NODE_W-1:0]               node_id,
    input  logic           [  NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input  logic           [       RATE_W-1:0]               c0_rate,
    input  logic           [      BURST_W-1:0]               c0_burst,
    input  logic                                             flow_reset_valid,
    input  logic           [       FLOW_W-1:0]               flow_reset_flow,
    input  logic           [      NUM_VCS-1:0]               front_valid,
    input  landing_entry_t [      NUM_VCS-1:0]               front,
    input  logic           [      NUM_VCS-1:0]               second_valid,
    input  landing_entry_t [      NUM_VCS-1:0]               second,
    input  logic                                             arrival_head,
    input  logic           [         VC_W-1:0]               arrival_vc,
    input  landing_entry_t                                   arrival,
    output logic                                             admit_valid,
    output logic           [         VC_W-1:0]               admit_vc,
    output logic           [       DESC_W-1:0]               admit_desc,
    output logic                                             admit_store,
    input  logic           [      NUM_VCS-1:0]               vc_idle,
    input  logic           [      NUM_VCS-1:0]               vc_lookahead,
    output logic                                             init_valid,
    output logic           [       DESC_W-1:0]               init_desc,
    output logic           [       PAGE_W-1:0]               init_pages,
    output logic           [       NODE_W-1:0]               init_src,
    output logic           [      CLASS_W-1:0]               init_cls,
    output ready_entry_t                                     ready_head,
    output logic                                             ready_empty,
    input  logic                                             ready_pop,
    output logic           [READY_COUNT_W-1:0]               ready_count,
    output logic                                             ready_next_valid,
    output ready_entry_t                                     ready_next,
    input  logic                                             pool_release_valid,
    input  logic           [       POOL_W-1:0]               pool_release_id,
    input  logic           [       PAGE_W-1:0]               region_release,
    input  logic                                             slot_release_valid,
    input  logic           [       NODE_W-1:0]               slot_release_src,
    input  logic                                             release_ack_valid,
    input  ack_msg_t                                         release_ack,
    output logic                                             ack_room,
    input  logic           [       NODE_W-1:0]               slot_query_src,
    output logic           [      CLASS_W-1:0]               slot_query_cls,
    output logic                                             bypass_valid,
    output logic                                             head_wait,
    input  logic                                             output_idle,
    input  logic                                             port_flit,
    input  logic                                             discard,
    output logic                                             ack_valid,
    input  logic                                             ack_ready,
    output ack_msg_t                                         ack_msg,
    output logic                                             protocol_error,
    output logic                                             discarded,
    output logic                                             discarded_fenced,
    output logic           [     DETAIL_W-1:0]               detail,
    output logic           [     DETAIL_W-1:0]               protocol_detail,
    output logic           [       PAGE_W-1:0]               region_used,
    output logic           [              1:0]               expected_corrected,
    output logic           [              1:0]               expected_double,
    output logic                                             fence_start
);

  phk_egress_heads_if heads ();
  phk_egress_admit_if admit ();
  phk_egress_init_if init ();
  phk_egress_ready_if ready ();
  phk_egress_retire_if retire ();
  phk_egress_port_if port ();
  phk_ack_if ack_out ();

  assign heads.front_valid = front_valid;
  assign heads.front = front;
  assign heads.second_valid = second_valid;
  assign heads.second = second;
  assign heads.arrival_head = arrival_head;
  assign heads.arrival_vc = arrival_vc;
  assign heads.arrival = arrival;

  assign admit_valid = admit.valid;
  assign admit_vc = admit.vc;
  assign admit_desc = admit.desc;
  assign admit_store = admit.store;
  assign admit.vc_idle = vc_idle;
  assign admit.vc_lookahead = vc_lookahead;

  assign init_valid = init.valid;
  assign init_desc = init.desc;
  assign init_pages = init.pages;
  assign init_src = init.src;
  assign init_cls = init.cls;

  assign ready_head = ready.head;
  assign ready_empty = ready.empty;
  assign ready.pop = ready_pop;
  assign ready_count = ready.count;
  assign ready_next_valid = ready.next_valid;
  assign ready_next = ready.next;

  assign retire.pool_valid = pool_release_valid;
  assign retire.pool_id = pool_release_id;
  assign retire.region = region_release;
  assign retire.slot_valid = slot_release_valid;
  assign retire.slot_src = slot_release_src;
  assign retire.ack_valid = release_ack_valid;
  assign retire.ack = release_ack;
  assign ack_room = retire.ack_room;
  assign retire.query_src = slot_query_src;
  assign slot_query_cls = retire.query_cls;

  assign bypass_valid = port.bypass_valid;
  assign head_wait = port.head_wait;
  assign port.idle = output_idle;
  assign port.flit = port_flit;
  assign port.discard = discard;

  assign ack_valid = ack_out.valid;
  assign ack_out.ready = ack_ready;
  assign ack_msg = ack_out.msg;

  phk_egress_decide #(
      .NODES(NODES)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_id           (node_id),
      .class_weight      (class_weight),
      .c0_rate           (c0_rate),
      .c0_burst          (c0_burst),
      .flow_reset_valid  (flow_reset_valid),
      .flow_reset_flow   (flow_reset_flow),
      .heads             (heads),
      .admit             (admit),
      .init              (init),
      .ready             (ready),
      .retire            (retire),
      .port              (port),
      .ack_out           (ack_out),
      .protocol_error    (protocol_error),
      .discarded         (discarded),
      .discarded_fenced  (discarded_fenced),
      .detail            (detail),
      .protocol_detail   (protocol_detail),
      .region_used       (region_used),
      .expected_corrected(expected_corrected),
      .expected_double   (expected_double),
      .fence_start       (fence_start)
  );

endmodule
