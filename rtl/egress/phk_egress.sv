module phk_egress
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter  int unsigned MESH_X = 4,
    parameter  int unsigned MESH_Y = 4,
    localparam int unsigned NODES  = MESH_X * MESH_Y
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic              [NODE_W-1:0] node_id,
    // verilator lint_off UNUSEDSIGNAL
    // the egress reads its port enable, the stall limit and the class settings
    input cfg_t                           cfg,
    // verilator lint_on UNUSEDSIGNAL
          phk_link_if.rx                  from_router,
          phk_axis_if.master              m_axis,
          phk_space_if.tx                 space_out,
          phk_space_if.rx                 space_in,
          phk_stat_if.unit                stat
);

  localparam logic [2:0] ECC_PLACE_LANDING = 3'd5;
  localparam logic [2:0] ECC_PLACE_STORE = 3'd6;
  localparam logic [2:0] ECC_PLACE_TABLE = 3'd7;
  localparam logic [2:0] TABLE_STATIC = 3'd2;
  localparam logic [2:0] TABLE_PROGRESS = 3'd3;
  localparam logic [2:0] TABLE_EXPECTED = 3'd4;

  // unit bundles
  phk_egress_heads_if heads ();
  phk_egress_admit_if admit ();
  phk_egress_init_if init ();
  phk_egress_ready_if ready ();
  phk_egress_retire_if retire ();
  phk_egress_port_if port ();
  phk_egress_progress_if progress ();
  phk_egress_lookup_if lookup ();
  phk_egress_read_if read ();
  logic discard;

  // landing buffers
  logic pop_valid;
  logic [VC_W-1:0] pop_vc;
  // verilator lint_off UNUSEDSIGNAL
  // the check bits of a bypassed payload stop here
  payload_code_t arrival_payload;
  // verilator lint_on UNUSEDSIGNAL
  payload_code_t popped_payload;
  logic payload_corrected;
  logic payload_uncorrected;
  logic [VC_W-1:0] payload_vc;
  logic landing_corrected;
  logic landing_uncorrected;
  logic landing_repaired;
  logic refill_corrected;
  logic refill_uncorrected;
  logic refill_repaired;
  logic [VC_W-1:0] refill_vc;

  // head decision
  logic protocol_error;
  logic decide_discarded;
  logic decide_fenced;
  logic [DETAIL_W-1:0] decide_detail;
  logic fence_start;

  // grant unit
  logic grant_valid;
  space_msg_t grant_msg;
  logic grant_taken;
  logic wanted;
  logic [$clog2(NODES)-1:0] chosen_source;
  logic wanted_sent;
  logic [$clog2(NODES)-1:0] wanted_source;
  logic grant_protocol;
  logic [DETAIL_W-1:0] grant_detail;
  logic flow_reset_hit;
  logic [$clog2(NODES * NUM_CLASSES)-1:0] flow_reset_flow;

  // a flow reset names this port as its destination
  assign flow_reset_hit = cfg.flow_reset.valid && (cfg.flow_reset.dest == node_id) &&
      (32'(cfg.flow_reset.src) < NODES);
  assign flow_reset_flow = {cfg.flow_reset.src[$clog2(NODES)-1:0], cfg.flow_reset.cls};

  // store and pages
  logic [PAGE_W-1:0] free_page;
  logic [PAGE_COUNT_W-1:0] free_count;
  logic alloc_valid;
  logic link_valid;
  logic [PAGE_W-1:0] link_from;
  logic store_write;
  logic [STORE_ADDR_W-1:0] store_write_addr;
  logic [STORE_ADDR_W-1:0] store_read_addr;

  // reader
  logic reader_busy;
  logic [1:0] desc_corrected;
  logic [1:0] desc_double;
  logic [1:0] expected_corrected;
  logic [1:0] expected_double;
  logic [PAGE_W-1:0] next_lookup;
  logic [PAGE_W-1:0] next_page;
  logic release_valid;
  logic [PAGE_W-1:0] release_first;
  logic [PAGE_W-1:0] release_last;
  logic [PAGE_COUNT_W-1:0] release_count;
  logic abandon_valid;
  logic [DESC_W-1:0] abandon_desc;
  logic reader_dropped;
  logic reader_fenced;
  logic reader_lost;
  logic [DETAIL_W-1:0] reader_detail;
  logic [1:0] desc_lost;
  logic [PAGE_W-1:0] record_first;
  logic [PAGE_W-1:0] record_last;

  // output
  logic tx_packet;
  logic tx_error_packet;
  logic [1:0] beat_dropped;
  logic stall_event;
  logic store_corrected;
  logic store_uncorrected;
  logic [DETAIL_W-1:0] output_detail;
  logic [DETAIL_W-1:0] output_drop_detail;

  // error reports
  logic [DETAIL_W-1:0] drop_detail;
  logic any_dropped;
  logic fenced_dropped;
  logic [DETAIL_W-1:4] fenced_detail;

  phk_egress_landing u_landing (
      .clk                (clk),
      .rst_n              (rst_n),
      .from_router        (from_router),
      .heads              (heads),
      .pop_valid          (pop_valid),
      .pop_vc             (pop_vc),
      .arrival_payload    (arrival_payload),
      .popped_payload     (popped_payload),
      .ecc_corrected      (landing_corrected),
      .ecc_uncorrected    (landing_uncorrected),
      .hdr_repaired       (landing_repaired),
      .ram_corrected      (refill_corrected),
      .ram_uncorrected    (refill_uncorrected),
      .ram_repaired       (refill_repaired),
      .ram_vc             (refill_vc),
      .payload_corrected  (payload_corrected),
      .payload_uncorrected(payload_uncorrected),
      .payload_vc         (payload_vc)
  );

  phk_egress_decide #(
      .NODES(NODES)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_id           (node_id),
      .flow_reset_valid  (flow_reset_hit),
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
      .retired           (decide_discarded),
      .retired_fenced    (decide_fenced),
      .protocol_error    (protocol_error),
      .detail            (decide_detail),
      .expected_corrected(expected_corrected),
      .expected_double   (expected_double),
      .fence_start       (fence_start)
  );

  // space requests and returns
  phk_egress_grant #(
      .NODES(NODES)
  ) u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (node_id),
      .class_weight   (cfg.class_weight),
      .space_in       (space_in),
      .grant_valid    (grant_valid),
      .grant_msg      (grant_msg),
      .grant_taken    (grant_taken),
      .wanted         (wanted),
      .chosen_source  (chosen_source),
      .wanted_sent    (wanted_sent),
      .wanted_source  (wanted_source),
      .protocol_valid (grant_protocol),
      .protocol_detail(grant_detail)
  );

  // The bypass beat is taken from the arrival at this level, so the payload does not pass
  // through the decide unit.
  assign port.bypass_beat = '{
          data: arrival_payload[DATA_W-1:0],
          bytes: arrival_payload[DATA_W+:BYTES_W],
          last: heads.arrival.ctrl.ftype[1],
          error: heads.arrival.ctrl.error || heads.arrival.ctrl.poison,
          src: heads.arrival.hdr.src,
          cls: heads.arrival.hdr.cls
      };
  assign port.discard = discard;

  phk_egress_writer u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .heads        (heads),
      .admit        (admit),
      .pop_valid    (pop_valid),
      .pop_vc       (pop_vc),
      .abandon_valid(abandon_valid),
      .abandon_desc (abandon_desc),
      .free_page    (free_page),
      .alloc_valid  (alloc_valid),
      .link_valid   (link_valid),
      .link_from    (link_from),
      .popped_error (payload_uncorrected),
      .store_write  (store_write),
      .store_addr   (store_write_addr),
      .progress     (progress)
  );

  phk_egress_pages u_pages (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc_valid),
      .head_page    (free_page),
      .free_count   (free_count),
      .link_valid   (link_valid),
      .link_from    (link_from),
      .link_to      (free_page),
      .release_valid(release_valid),
      .release_first(release_first),
      .release_last (release_last),
      .release_count(release_count),
      .lookup_page  (next_lookup),
      .lookup_next  (next_page)
  );

  phk_egress_desc u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (init),
      .progress       (progress),
      .ready          (ready),
      .lookup         (lookup),
      .table_corrected(desc_corrected),
      .table_double   (desc_double),
      .table_lost     (desc_lost),
      .record_first   (record_first),
      .record_last    (record_last)
  );

  // Reorder store, one write and one read every cycle. The payload is written a cycle after
  // its pop, when it comes out of the landing RAM, and goes straight from the landing unit to
  // the store.
  phk_ram_1r1w #(
      .WIDTH(PAYLOAD_CODE_W),
      .DEPTH(STORE_FLITS)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(store_write_addr),
      .wr_data(popped_payload),
      .rd_en  (read.valid),
      .rd_addr(store_read_addr),
      .rd_data(read.data)
  );

  phk_egress_reader u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .class_weight  (cfg.class_weight),
      .c0_rate       (cfg.c0_rate),
      .c0_burst      (cfg.c0_burst),
      .port_flit     (port.flit),
      .ready         (ready),
      .lookup        (lookup),
      .lookup_lost   (desc_lost),
      .record_first  (record_first),
      .record_last   (record_last),
      .progress      (progress),
      .next_lookup   (next_lookup),
      .next_page     (next_page),
      .link_valid    (link_valid),
      .link_from     (link_from),
      .link_to       (free_page),
      .busy          (reader_busy),
      .read          (read),
      .store_addr    (store_read_addr),
      .release_valid (release_valid),
      .release_first (release_first),
      .release_last  (release_last),
      .release_count (release_count),
      .retire        (retire),
      .abandon_valid (abandon_valid),
      .abandon_desc  (abandon_desc),
      .dropped       (reader_dropped),
      .dropped_fenced(reader_fenced),
      .lost_retired  (reader_lost),
      .detail        (reader_detail)
  );

  phk_egress_output u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_enable    (cfg.port_enable[node_id]),
      .stall_limit    (cfg.stall_limit),
      .read           (read),
      .port           (port),
      .m_axis         (m_axis),
      .tx_packet      (tx_packet),
      .tx_error_packet(tx_error_packet),
      .beat_dropped   (beat_dropped),
      .stall_event    (stall_event),
      .ecc_corrected  (store_corrected),
      .ecc_uncorrected(store_uncorrected),
      .detail         (output_detail),
      .drop_detail    (output_drop_detail)
  );

  // the appends in the push register of the decision count as queued
  assign read.store_idle = !reader_busy && (ready.append == '0);
  assign discard = read.discard;

  // ecc event found at the link, in a landing buffer refill or payload read, or in the store
  function automatic logic [DETAIL_W-1:0] ecc_detail(logic at_link, logic at_refill,
                                                     logic at_payload);
    if (at_link) return {10'(0), ECC_PLACE_LANDING, 3'(heads.arrival_vc)};
    if (at_refill) return {10'(0), ECC_PLACE_LANDING, 3'(refill_vc)};
    if (at_payload) return {10'(0), ECC_PLACE_LANDING, 3'(payload_vc)};
    return {10'(0), ECC_PLACE_STORE, 3'(0)};
  endfunction

  // state table errors, four words at most in one cycle
  logic [3:0] table_corrected;
  logic [3:0] table_double;

  assign table_corrected = {expected_corrected, desc_corrected};
  assign table_double = {expected_double, desc_double};

  function automatic logic [DETAIL_W-1:0] table_detail(logic [1:0] desc_found);
    if (desc_found[0]) return {10'(0), ECC_PLACE_TABLE, TABLE_STATIC};
    if (desc_found[1]) return {10'(0), ECC_PLACE_TABLE, TABLE_PROGRESS};
    return {10'(0), ECC_PLACE_TABLE, TABLE_EXPECTED};
  endfunction

  // The sum saturates, because eight ecc events of one egress in one cycle would need faults
  // in eight RAMs read together.
  function automatic logic [INC_W-1:0] ecc_sum(logic [7:0] found);
    logic [INC_W:0] sum;
    sum = (INC_W + 1)'($countones(found));
    return sum[INC_W] ? '1 : sum[INC_W-1:0];
  endfunction

  // A packet retired for a fenced flow reports the fence instead of its drop, and one
  // retired for a lost descriptor word has only the double error of its read.
  // A head behind its expected number reports PROTOCOL instead of its drop.
  assign any_dropped = (decide_discarded && !decide_fenced && !protocol_error) ||
      (reader_dropped && !reader_fenced) || (beat_dropped != '0);
  assign fenced_dropped = decide_fenced || reader_fenced;
  assign fenced_detail = decide_fenced ? decide_detail[DETAIL_W-1:4] : reader_detail[DETAIL_W-1:4];

  always_comb begin
    if (decide_discarded && !decide_fenced && !protocol_error) begin
      drop_detail = decide_detail;
    end else if (reader_dropped && !reader_fenced) begin
      drop_detail = reader_detail;
    end else begin
      drop_detail = output_drop_detail;
    end
  end

  // counters and error events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
      stat.err <= '0;
      stat.err_seen <= '0;
    end else begin
      stat.inc <= '0;
      stat.inc[CNT_TX_PACKETS] <= INC_W'(tx_packet);
      stat.inc[CNT_TX_FLITS] <= INC_W'(port.flit);
      stat.inc[CNT_TX_ERROR_PACKETS] <= INC_W'(tx_error_packet);
      stat.inc[CNT_TX_DISCARDS] <= INC_W'(decide_discarded) + INC_W'(reader_dropped) +
          INC_W'(reader_lost) + INC_W'(beat_dropped);
      stat.inc[CNT_STALL_EVENTS] <= INC_W'(stall_event);
      stat.inc[CNT_ECC_CORRECTED] <= ecc_sum(
          {landing_corrected, refill_corrected, payload_corrected, store_corrected, table_corrected}
      );
      stat.inc[CNT_ECC_UNCORRECTED] <= ecc_sum(
          {
            landing_uncorrected,
            refill_uncorrected,
            payload_uncorrected,
            store_uncorrected,
            table_double
          }
      );
      stat.inc[CNT_HDR_REPAIRS] <= INC_W'(landing_repaired) + INC_W'(refill_repaired);

      stat.err_seen <= '0;
      stat.err_seen[ERR_ECC_SINGLE] <= landing_corrected || refill_corrected ||
          payload_corrected || store_corrected || (table_corrected != '0);
      stat.err_seen[ERR_ECC_DOUBLE] <= landing_uncorrected || refill_uncorrected ||
          payload_uncorrected || store_uncorrected || (table_double != '0);
      stat.err_seen[ERR_HDR_COPY] <= landing_repaired || refill_repaired;
      stat.err_seen[ERR_ERROR_DELIVERY] <= tx_error_packet;
      stat.err_seen[ERR_EGRESS_DROP] <= any_dropped && cfg.port_enable[node_id];
      stat.err_seen[ERR_STALL] <= stall_event;
      stat.err_seen[ERR_PORT_DISABLED] <= any_dropped && !cfg.port_enable[node_id];
      stat.err_seen[ERR_PROTOCOL] <= protocol_error || grant_protocol;
      stat.err_seen[ERR_FLOW_FENCED] <= fence_start || fenced_dropped;

      // The event carries the lowest kind found, except that the start of a fence goes
      // first, so that the captured event names the flow.
      stat.err <= '0;
      if (fence_start) begin
        stat.err <= '{
            valid: 1'b1,
            kind: ERR_FLOW_FENCED,
            detail: {decide_detail[15:4], 1'b1, TABLE_EXPECTED}
        };
      end else if (fenced_dropped) begin
        stat.err <= '{valid: 1'b1, kind: ERR_FLOW_FENCED, detail: {fenced_detail, 4'd0}};
      end else if (landing_corrected || refill_corrected || payload_corrected || store_corrected) begin
        stat.err <= '{
            valid: 1'b1,
            kind: ERR_ECC_SINGLE,
            detail: ecc_detail(landing_corrected, refill_corrected, payload_corrected)
        };
      end else if (table_corrected != '0) begin
        stat.err <= '{valid: 1'b1, kind: ERR_ECC_SINGLE, detail: table_detail(desc_corrected)};
      end else if (landing_uncorrected || refill_uncorrected || payload_uncorrected ||
                   store_uncorrected) begin
        stat.err <= '{
            valid: 1'b1,
            kind: ERR_ECC_DOUBLE,
            detail: ecc_detail(landing_uncorrected, refill_uncorrected, payload_uncorrected)
        };
      end else if (table_double != '0) begin
        stat.err <= '{valid: 1'b1, kind: ERR_ECC_DOUBLE, detail: table_detail(desc_double)};
      end else if (landing_repaired || refill_repaired) begin
        stat.err <= '{
            valid: 1'b1,
            kind: ERR_HDR_COPY,
            detail: ecc_detail(landing_repaired, refill_repaired, 1'b0)
        };
      end else if (tx_error_packet) begin
        stat.err <= '{valid: 1'b1, kind: ERR_ERROR_DELIVERY, detail: output_detail};
      end else if (any_dropped && cfg.port_enable[node_id]) begin
        stat.err <= '{valid: 1'b1, kind: ERR_EGRESS_DROP, detail: drop_detail};
      end else if (stall_event) begin
        stat.err <= '{valid: 1'b1, kind: ERR_STALL, detail: output_detail};
      end else if (any_dropped) begin
        stat.err <= '{valid: 1'b1, kind: ERR_PORT_DISABLED, detail: drop_detail};
      end else if (protocol_error) begin
        stat.err <= '{valid: 1'b1, kind: ERR_PROTOCOL, detail: decide_detail};
      end else if (grant_protocol) begin
        stat.err <= '{valid: 1'b1, kind: ERR_PROTOCOL, detail: grant_detail};
      end
    end
  end

endmodule
