module tb_egress_bench
  import phk_pkg::*;
  import tb_egress_pkg::*;
#(
    parameter int unsigned MESH_X  = 4,
    parameter int unsigned MESH_Y  = 4,
    parameter int unsigned NODE_ID = 5
);

  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned SHARE_FLITS = PAGE_FLITS * share_pages(NODES);

  logic clk;
  logic rst_n;
  cfg_t cfg;

  phk_link_if link ();
  phk_axis_if #(.USER_W(M_TUSER_W)) axis ();
  phk_space_if space_out ();
  phk_space_if space_in ();
  phk_stat_if stat ();

  phk_egress #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (NODE_W'(NODE_ID)),
      .cfg        (cfg),
      .from_router(link),
      .m_axis     (axis),
      .space_out  (space_out),
      .space_in   (space_in),
      .stat       (stat)
  );

  // link flit coding
  logic drive_valid;
  logic [VC_W-1:0] drive_vc;
  ctrl_t drive_ctrl;
  header_t drive_hdr;
  payload_t drive_payload;
  ctrl_code_t ctrl_code;
  header_code_t hdr_code;
  payload_code_t payload_code;
  payload_code_t payload_flip;
  header_code_t hdr_flip;

  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_enc (
      .data(drive_ctrl),
      .code(ctrl_code)
  );
  phk_secded_enc #(
      .DATA_BITS(HEADER_W)
  ) u_hdr_enc (
      .data(drive_hdr),
      .code(hdr_code)
  );
  phk_secded_enc #(
      .DATA_BITS(PAYLOAD_W)
  ) u_payload_enc (
      .data(drive_payload),
      .code(payload_code)
  );

  assign link.valid = drive_valid;
  assign link.vc = drive_vc;
  assign link.flit = '{
          ctrl_a: ctrl_code,
          ctrl_b: ctrl_code,
          hdr_a: hdr_code ^ hdr_flip,
          hdr_b: hdr_code,
          birth: '0,
          level: '0,
          payload: payload_code ^ payload_flip
      };

  // stimulus and checking state
  tb_model model;
  tb_packet source_queue[MAX_NODES][$];
  longint source_busy[MAX_NODES];
  bit source_waited[MAX_NODES];
  tb_packet network[$];
  longint ordered_arrival[MAX_NODES*NUM_CLASSES];
  tb_packet vc_queue[NUM_VCS][$];
  int unsigned vc_flit[NUM_VCS];
  int credits[NUM_VCS];
  longint cycle;
  longint last_activity;
  bit running;
  int unsigned ready_percent;
  int unsigned ack_ready_percent;
  int unsigned link_idle_percent;
  int unsigned escape_percent;
  int unsigned max_delay;
  int unsigned flip_percent;
  bit sink_block;
  bit link_hold;
  longint counters[NUM_COUNTERS];
  logic [DATA_W-1:0] frame_beats[$];
  int unsigned frame_bytes[$];
  longint frame_first;
  int unsigned flips_injected;
  longint watchdog;
  longint decided[int];
  longint promoted[$];
  // chosen source of the grant unit when an acknowledgement was taken while its request
  // waited, otherwise -1
  int wanted_loaded[$];
  int unsigned chosen_acks = 0;
  int unsigned other_wanted_acks = 0;
  space_msg_t arrived[$];
  bit message_hold = 1'b0;
  bit discard_seen = 1'b0;
  longint discard_left = -1;
  bit release_reset = 1'b0;
  bit reset_edge = 1'b0;
  int unsigned upset_percent = 0;
  int unsigned upsets = 0;
  bit upset_live[NUM_VCS*VC_DEPTH];
  bit payload_live[NUM_VCS*VC_DEPTH];
  bit upset_vcs[NUM_VCS];
  int unsigned store_upset_percent = 0;
  int unsigned store_upsets = 0;
  bit store_live[STORE_FLITS];
  int link_flip_vc[longint];
  int unsigned ecc_reports[8];
  int unsigned double_reports[8];
  longint expect_uncorrected = 0;
  // double upset armed for one flit in the landing payload RAM or the store
  tb_packet upset_target = null;
  int upset_index;
  bit upset_in_store;
  int upset_address = -1;
  bit upset_applied;
  int unsigned seed;
  string test;
  longint class_beats[NUM_CLASSES];
  // longest wait of a presented beat, the drain interval R of the progress bound
  int unsigned sink_wait = 0;
  int unsigned drain_interval = 1;
  // expected number words damaged by the fence test, and the reports they raise
  int unsigned table_damage = 0;
  logic [DETAIL_W-1:0] fence_reports[$];
  int unsigned protocol_reports = 0;
  logic [DETAIL_W-1:0] protocol_detail;
  int unsigned drop_reports = 0;
  // retirements reported as fence events without the start bit, drops per flow, and the
  // descriptor words damaged by the lost descriptor test
  logic [DETAIL_W-1:0] fence_drop_reports[$];
  int unsigned flow_drop_reports[MAX_NODES*NUM_CLASSES];
  int unsigned desc_damage = 0;
  logic [2:0] last_table_report;

  // only the bench of the requested mesh size runs its clock
  initial begin
    int unsigned mesh;
    mesh = 4;
    void'($value$plusargs("mesh=%d", mesh));
    clk   = 1'b0;
    rst_n = 1'b0;
    if (mesh == MESH_X) forever #5 clk = !clk;
  end

  // returned credits, output beats, acknowledgements and counters
  task automatic sample_outputs();
    if (axis.tvalid && !axis.tready) begin
      sink_wait++;
      if (sink_wait + 1 > drain_interval) drain_interval = sink_wait + 1;
    end else begin
      sink_wait = 0;
    end
    if (link.credit_valid) begin
      credits[link.credit_vc]++;
      if (credits[link.credit_vc] > VC_DEPTH) model.fail("credit returned beyond the vc depth");
    end
    if (axis.tvalid && axis.tready) begin
      int unsigned bytes;
      m_tuser_t user;
      bytes = $countones(axis.tkeep);
      if (axis.tkeep != phk_egress_pkg::keep_for(BYTES_W'(bytes)))
        model.fail($sformatf("tkeep %h not contiguous from byte 0", axis.tkeep));
      if (!axis.tlast && bytes != KEEP_W) model.fail("partial tkeep before tlast");
      user = axis.tuser;
      if (!axis.tlast && user.error) model.fail("error flag without tlast");
      if (frame_beats.size() == 0) frame_first = cycle - 1;
      class_beats[user.cls]++;
      frame_beats.push_back(axis.tdata);
      frame_bytes.push_back(bytes);
      if (axis.tlast) begin
        model.frame(user.src, user.cls, user.error, frame_beats, frame_bytes, frame_first, cycle - 1);
        frame_beats.delete();
        frame_bytes.delete();
      end
      last_activity = cycle;
    end
    if (space_out.valid && space_out.ready) begin
      space_msg_t msg = space_out.msg;
      if (msg.kind == SPACE_ACK) begin
        if (wanted_loaded.size() == 0) begin
          model.fail("acknowledgement never loaded");
        end else begin
          int chosen = wanted_loaded.pop_front();
          if (msg.wanted != (chosen >= 0 && int'(msg.dest) != chosen))
            model.fail($sformatf({"acknowledgement to %0d with wanted %0d, the grant unit ",
                                  "waiting for source %0d when it was sent"}, msg.dest,
                                 msg.wanted, chosen));
          if (chosen >= 0 && int'(msg.dest) == chosen) chosen_acks++;
          if (chosen >= 0 && int'(msg.dest) != chosen) other_wanted_acks++;
        end
      end
      arrived.push_back(msg);
      last_activity = cycle;
    end
    if (u_dut.u_decide.ack_pop)
      wanted_loaded.push_back(u_dut.wanted ? int'(u_dut.u_grant.chosen_source_q) : -1);
    for (int c = 0; c < NUM_COUNTERS; c++) counters[c] += stat.inc[c];
    if (stat.err_seen[ERR_PROTOCOL]) protocol_reports++;
    if (stat.err.valid && stat.err.kind == ERR_PROTOCOL) protocol_detail = stat.err.detail;
    check_report();
  endtask

  // Sources send into the space they hold, one flit per cycle each. A packet sent ordered
  // follows the escape path of its flow, and an open one any path. A message from the egress
  // acts after the decisions of its cycle. Requests and returns go to the grant unit one per
  // cycle.
  task automatic run_sources();
    for (int s = 0; s < NODES; s++) begin
      tb_packet p;
      int unsigned k;
      if (source_queue[s].size() == 0 || cycle < source_busy[s]) continue;
      p = source_queue[s][0];
      if (cycle < p.earliest) continue;
      if (!model.admit(p)) begin
        source_waited[s] = 1'b1;
        continue;
      end
      void'(source_queue[s].pop_front());
      source_waited[s] = 1'b0;
      model.send(p, cycle);
      k = tb_model::key(p.src, p.cls);
      p.arrival = cycle + ((p.delay >= 0) ? p.delay : $urandom_range(max_delay, 1));
      if (p.mode == MODE_ORDERED && p.force_escape != 0) begin
        if (p.arrival <= ordered_arrival[k]) p.arrival = ordered_arrival[k] + 1;
        ordered_arrival[k] = p.arrival;
        p.vc = escape_vc(CLASS_W'(p.cls));
      end else if (p.force_escape >= 0) begin
        p.vc = p.force_escape ? escape_vc(CLASS_W'(p.cls)) : adaptive_vc(CLASS_W'(p.cls));
      end else begin
        p.vc = ($urandom_range(99) < escape_percent) ? escape_vc(CLASS_W'(p.cls)) :
            adaptive_vc(CLASS_W'(p.cls));
      end
      network.push_back(p);
      source_busy[s] = cycle + p.flits;
    end
    for (int i = 0; i < network.size(); i++) begin
      if (network[i].arrival <= cycle) begin
        vc_queue[network[i].vc].push_back(network[i]);
        network.delete(i);
        i--;
      end
    end
    foreach (arrived[i]) model.space(arrived[i], cycle);
    arrived.delete();
    space_in.valid <= 1'b0;
    if (model.to_send.size() != 0 && !message_hold) begin
      space_in.valid <= 1'b1;
      space_in.msg <= model.to_send.pop_front();
    end
  endtask

  // router local output port: credits, no interleaving, atomic adaptive vcs
  task automatic drive_link();
    int unsigned ready_vcs[$];
    int unsigned v;
    tb_packet p;
    int unsigned i;
    drive_valid <= 1'b0;
    payload_flip <= '0;
    hdr_flip <= '0;
    if (link_hold || ($urandom_range(99) < link_idle_percent)) return;
    for (int c = 0; c < NUM_VCS; c++) begin
      if (vc_queue[c].size() == 0 || credits[c] == 0) continue;
      if (vc_flit[c] == 0 && c % 2 == 0 && credits[c] != VC_DEPTH) continue;
      if (vc_flit[c] == vc_queue[c][0].flits - 1 && cycle < vc_queue[c][0].tail_earliest) continue;
      ready_vcs.push_back(c);
    end
    if (ready_vcs.size() == 0) return;
    v = ready_vcs[$urandom_range(ready_vcs.size()-1)];
    p = vc_queue[v][0];
    i = vc_flit[v];
    credits[v]--;
    drive_valid <= 1'b1;
    drive_vc <= VC_W'(v);
    drive_ctrl <= '{
        ftype: flit_type_e'({i == p.flits - 1, i == 0}),
        poison: i == p.poison_at,
        error: (i == p.flits - 1) && p.error_tail
    };
    drive_hdr <= '0;
    if (i == 0) begin
      drive_hdr <= '{
          dest: NODE_W'(NODE_ID),
          src: NODE_W'(p.src),
          cls: CLASS_W'(p.cls),
          seq: SEQ_W'(p.seq),
          len: LEN_W'(p.len),
          epoch: p.epoch,
          mode: p.mode,
          route: '0
      };
      p.head_cycle = cycle;
      if ($urandom_range(99) < flip_percent) begin
        hdr_flip <= header_code_t'(3) << $urandom_range(HEADER_CODE_W - 2);
        flips_injected++;
        link_flip_vc[cycle] = v;
      end
    end
    drive_payload <= '{bytes: BYTES_W'(p.bytes_of(i)), data: p.data[i]};
    if ($urandom_range(99) < flip_percent) begin
      payload_flip <= payload_code_t'(1) << $urandom_range(PAYLOAD_CODE_W - 1);
      flips_injected++;
      link_flip_vc[cycle] = v;
    end
    if (i == p.link_double_at) begin
      payload_flip <= two_data_bits();
      link_flip_vc[cycle] = v;
    end
    if (i == p.flits - 1) begin
      p.tail_cycle = cycle;
      void'(vc_queue[v].pop_front());
      vc_flit[v] = 0;
    end else begin
      vc_flit[v] = i + 1;
    end
    last_activity = cycle;
  endtask

  // Single upsets in the control copy or the payload and double upsets in one header copy
  // of a landing buffer word must all be repaired. A word is upset once until rewritten,
  // so upsets never pile up beyond what the code can repair. Side fields and payloads sit
  // in two RAMs.
  task automatic upset_landing();
    int unsigned address;
    int unsigned kind;
    localparam int unsigned WORD_W = $bits(phk_egress_pkg::landing_word_t);
    localparam int unsigned HDR_A_LOW = HEADER_CODE_W;
    localparam int unsigned CTRL_B_LOW = 2 * HEADER_CODE_W;
    logic [WORD_W-1:0] flip;
    if (u_dut.u_landing.u_ram.wr_en) upset_live[u_dut.u_landing.u_ram.wr_addr] = 1'b0;
    if (u_dut.u_landing.u_payload_ram.wr_en) begin
      payload_live[u_dut.u_landing.u_payload_ram.wr_addr] = 1'b0;
    end
    if ($urandom_range(99) >= upset_percent) return;
    address = $urandom_range(NUM_VCS * VC_DEPTH - 1);
    kind = $urandom_range(2);
    if (kind == 2) begin
      if (payload_live[address]) return;
      u_dut.u_landing.u_payload_ram.memory[address][$urandom_range(PAYLOAD_CODE_W-1)] ^= 1'b1;
      payload_live[address] = 1'b1;
    end else begin
      if (upset_live[address]) return;
      flip = '0;
      if (kind == 0) begin
        int unsigned bit_index = HDR_A_LOW + $urandom_range(HEADER_CODE_W - 2);
        flip[bit_index]   = 1'b1;
        flip[bit_index+1] = 1'b1;
      end else begin
        flip[CTRL_B_LOW+$urandom_range(CTRL_CODE_W-1)] = 1'b1;
      end
      u_dut.u_landing.u_ram.memory[address] = u_dut.u_landing.u_ram.memory[address] ^ flip;
      upset_live[address] = 1'b1;
    end
    upset_vcs[address/VC_DEPTH] = 1'b1;
    upsets++;
  endtask

  function automatic payload_code_t two_data_bits();
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(DATA_W - 1);
    second = $urandom_range(DATA_W - 2);
    if (second >= first) second++;
    return (payload_code_t'(1) << first) | (payload_code_t'(1) << second);
  endfunction

  // The armed word is found as it is written and upset after the write has landed, so the
  // flit is read back with two bad data bits.
  task automatic watch_upset_target();
    logic [DATA_W-1:0] want;
    if (upset_target == null || upset_applied || upset_address >= 0) return;
    want = upset_target.data[upset_index];
    if (!upset_in_store && u_dut.u_landing.u_payload_ram.wr_en &&
        u_dut.u_landing.u_payload_ram.wr_data[DATA_W-1:0] == want) begin
      upset_address = int'(u_dut.u_landing.u_payload_ram.wr_addr);
    end
    if (upset_in_store && u_dut.u_store.wr_en && u_dut.u_store.wr_data[DATA_W-1:0] == want) begin
      upset_address = int'(u_dut.u_store.wr_addr);
    end
  endtask

  always @(negedge clk) begin
    payload_code_t flip;
    if (upset_address >= 0) begin
      flip = two_data_bits();
      if (upset_in_store) begin
        u_dut.u_store.memory[upset_address] = u_dut.u_store.memory[upset_address] ^ flip;
      end else begin
        u_dut.u_landing.u_payload_ram.memory[upset_address] =
            u_dut.u_landing.u_payload_ram.memory[upset_address] ^ flip;
        upset_vcs[upset_address/VC_DEPTH] = 1'b1;
      end
      upset_address = -1;
      upset_applied = 1'b1;
    end
  end

  // single upsets in the reorder store, at most one per word until it is rewritten
  task automatic upset_store();
    int unsigned address;
    if (u_dut.u_store.wr_en) store_live[u_dut.u_store.wr_addr] = 1'b0;
    if ($urandom_range(99) >= store_upset_percent) return;
    address = $urandom_range(STORE_FLITS - 1);
    if (store_live[address]) return;
    u_dut.u_store.memory[address][$urandom_range(PAYLOAD_CODE_W-1)] ^= 1'b1;
    store_live[address] = 1'b1;
    store_upsets++;
  endtask

  // error reports: ecc place and vc, and the source and class of egress events
  task automatic check_report();
    err_evt_t report;
    int unsigned place;
    int unsigned vc;
    report = stat.err;
    if (!report.valid) return;
    place = report.detail[5:3];
    vc = report.detail[2:0];
    case (report.kind)
      ERR_ECC_SINGLE, ERR_ECC_DOUBLE, ERR_HDR_COPY: begin
        bit known = 1'b0;
        ecc_reports[place]++;
        if (report.kind == ERR_ECC_DOUBLE) double_reports[place]++;
        if (report.detail[15:6] != '0) model.fail($sformatf("ecc detail %h", report.detail));
        if (place == 6) begin
          known = (vc == 0) && (store_upsets != 0) && (report.kind != ERR_HDR_COPY);
        end else if (place == 7) begin
          known = (report.kind == ERR_ECC_DOUBLE) &&
              (((vc == 4) && (table_damage != 0)) || ((vc inside {2, 3}) && (desc_damage != 0)));
          last_table_report = 3'(vc);
        end else if (place == 5) begin
          for (longint c = cycle - 4; c < cycle; c++) begin
            if (link_flip_vc.exists(c) && link_flip_vc[c] == vc) known = 1'b1;
          end
          if (upset_vcs[vc]) known = 1'b1;
        end
        if (!known)
          model.fail($sformatf("%s report with place %0d vc %0d", report.kind.name(), place, vc));
      end
      ERR_ERROR_DELIVERY, ERR_EGRESS_DROP, ERR_STALL, ERR_PORT_DISABLED, ERR_PROTOCOL: begin
        if (report.detail[15:8] >= NODES || report.detail[7:4] >= NUM_CLASSES)
          model.fail($sformatf("%s report with detail %h", report.kind.name(), report.detail));
        if (report.kind == ERR_EGRESS_DROP) drop_reports++;
        if (report.kind inside {ERR_EGRESS_DROP, ERR_PORT_DISABLED} &&
            report.detail[15:8] < NODES && report.detail[7:4] < NUM_CLASSES)
          flow_drop_reports[tb_model::key(report.detail[15:8], report.detail[7:4])]++;
      end
      ERR_FLOW_FENCED: begin
        if (report.detail[3]) begin
          fence_reports.push_back(report.detail);
        end else begin
          fence_drop_reports.push_back(report.detail);
          if (report.detail[2:0] != '0)
            model.fail($sformatf("FLOW_FENCED without the start bit has detail %h", report.detail));
        end
      end
      default: model.fail($sformatf("egress reports %s", report.kind.name()));
    endcase
  endtask

  always @(posedge clk) begin
    if (running) begin
      cycle++;
      if (release_reset) begin
        rst_n <= 1'b1;
        release_reset = 1'b0;
      end
      // the outputs sampled at a one-edge reset belong to the traffic before it
      if (reset_edge) reset_edge = 1'b0;
      else sample_outputs();
      if (u_dut.u_decide.take && u_dut.u_decide.hdr_q.src == NODE_W'(1) &&
          u_dut.u_decide.hdr_q.cls == '0)
        decided[int'(u_dut.u_decide.hdr_q.seq)] = cycle - 1;
      if (u_dut.u_decide.promote_append) promoted.push_back(cycle - 1);
      if (discard_seen && !u_dut.discard) discard_left = cycle - 1;
      discard_seen = u_dut.discard;
      run_sources();
      drive_link();
      if (upset_percent != 0) upset_landing();
      if (store_upset_percent != 0) upset_store();
      watch_upset_target();
      axis.tready <= !sink_block && ($urandom_range(99) < ready_percent);
      space_out.ready <= ($urandom_range(99) < ack_ready_percent);
      if (cycle > watchdog) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

  function automatic bit stimulus_done();
    for (int s = 0; s < NODES; s++) if (source_queue[s].size() != 0) return 1'b0;
    for (int v = 0; v < NUM_VCS; v++) if (vc_queue[v].size() != 0) return 1'b0;
    return network.size() == 0;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(int unsigned quiet);
    while (!stimulus_done() || (cycle - last_activity) < quiet) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    drive_valid = 1'b0;
    drive_vc = '0;
    drive_ctrl = '0;
    drive_hdr = '0;
    drive_payload = '0;
    payload_flip = '0;
    hdr_flip = '0;
    axis.tready = 1'b0;
    space_out.ready = 1'b0;
    space_in.valid = 1'b0;
    space_in.msg = '0;
    repeat (4) @(posedge clk);
    if (axis.tvalid !== 1'b0 || link.credit_valid !== 1'b0 || space_out.valid !== 1'b0)
      model.fail("output active during reset");
    rst_n <= 1'b1;
  endtask

  function automatic tb_packet make(int unsigned src, int unsigned cls, int unsigned len);
    tb_packet p = new(src, cls, len);
    p.fill();
    source_queue[src].push_back(p);
    return p;
  endfunction

  function automatic int unsigned random_len(int unsigned max_len);
    int unsigned pick = $urandom_range(99);
    if (pick < 40) return $urandom_range(4, 1);
    if (pick < 85) return $urandom_range((max_len < 40) ? max_len : 40, 1);
    return $urandom_range(max_len, 1);
  endfunction

  // random traffic from several sources with the admission rules
  task automatic test_random();
    int unsigned packets = 400;
    int unsigned sources = NODES;
    int unsigned classes = NUM_CLASSES;
    int unsigned max_len = 40;
    int unsigned error_percent = 0;
    int unsigned blocks = 0;
    void'($value$plusargs("packets=%d", packets));
    void'($value$plusargs("sources=%d", sources));
    void'($value$plusargs("classes=%d", classes));
    void'($value$plusargs("maxlen=%d", max_len));
    void'($value$plusargs("error=%d", error_percent));
    void'($value$plusargs("blocks=%d", blocks));
    // with sink stops past the stall limit any packet may be discarded
    if (blocks != 0) begin
      fork
        begin
          repeat (blocks) begin
            wait_cycles($urandom_range(1500, 300));
            sink_block = 1'b1;
            wait_cycles($urandom_range(2 * cfg.stall_limit, 20));
            sink_block = 1'b0;
          end
        end
      join_none
    end
    for (int unsigned n = 0; n < packets; n++) begin
      tb_packet p;
      int unsigned len = random_len(max_len);
      p = new($urandom_range(sources - 1), $urandom_range(classes - 1), len);
      p.droppable = (blocks != 0);
      if (len >= 2 && $urandom_range(99) < error_percent) begin
        p.error_tail = 1'b1;
        p.flits = $urandom_range(len, 2);
      end
      p.fill();
      source_queue[p.src].push_back(p);
    end
    wait_drained(400);
  endtask

  // first flit in to tvalid with the ready queue empty and the output idle, two cycles because
  // the head is compared with its expected number before it goes past the store
  task automatic test_latency();
    int unsigned rounds = 40;
    int worst = 0;
    tb_packet p;
    ready_percent = 100;
    max_delay = 1;
    for (int unsigned n = 0; n < rounds; n++) begin
      p = make((n * 7) % NODES, n % NUM_CLASSES, (n % 3 == 0) ? 1 : 1 + n % 9);
      p.delay = 1;
      wait_drained(20);
      if (p.first_beat_cycle - p.head_cycle > worst) worst = p.first_beat_cycle - p.head_cycle;
      if (p.first_beat_cycle - p.head_cycle != 2) begin
        model.fail(
            $sformatf(
            "%s first beat %0d cycles after its head", p.name(), p.first_beat_cycle - p.head_cycle
            ));
      end
    end
    $display("bypass latency: worst %0d cycle(s) from head on the link to tvalid", worst);
  endtask

  // One-flit packets back to back, one flit per cycle in and out. The sources offer the port
  // rate between them, one packet a cycle in turn, so they stay within their shares. With
  // +hot=1 each source sends as fast as its space allows instead. Every source then runs
  // short and asks, and the GRANT and RECALL messages take turns with the acknowledgements at
  // the message port, which one-flit packets fill alone. The link is then checked against the
  // messages the port carried, one a cycle.
  task automatic test_line_rate();
    int unsigned packets = 4000;
    bit disable_port = 1'b0;
    bit hot = 1'b0;
    int unsigned sources = NODES - 1;
    int unsigned classes = NUM_CLASSES;
    longint first_in;
    longint last_in;
    longint last_out;
    longint link_flits;
    longint out_flits;
    longint offered;
    int unsigned messages_first;
    int unsigned messages_last;
    int idle_empty = 0;
    int idle_credit = 0;
    int idle_other = 0;
    void'($value$plusargs("packets=%d", packets));
    void'($value$plusargs("disable=%d", disable_port));
    void'($value$plusargs("hot=%d", hot));
    void'($value$plusargs("sources=%d", sources));
    void'($value$plusargs("classes=%d", classes));
    ready_percent = 100;
    max_delay = 4;
    escape_percent = 0;
    if (disable_port) cfg.port_enable[NODE_ID] = 1'b0;
    offered = cycle + 8;
    for (int n = 0; n < packets; n++) begin
      int unsigned src = n % sources;
      tb_packet p = make((src >= NODE_ID) ? src + 1 : src, (n / sources) % classes, 1);
      // escape vcs take a new head right after a tail
      p.force_escape = 1;
      p.droppable  = disable_port;
      if (!hot) p.earliest = offered + n;
    end
    first_in = -1;
    last_in = 0;
    last_out = 0;
    link_flits = 0;
    out_flits = 0;
    messages_first = 0;
    messages_last = 0;
    while (!stimulus_done() || (cycle - last_activity) < 100) begin
      @(posedge clk);
      if (drive_valid) begin
        if (first_in < 0) begin
          first_in = cycle;
          messages_first = model.acks_seen + model.grants_seen + model.recalls_seen;
        end
        last_in = cycle;
        messages_last = model.acks_seen + model.grants_seen + model.recalls_seen;
        link_flits++;
      end
      if (axis.tvalid && axis.tready) begin
        last_out = cycle;
        out_flits++;
      end
      if (!drive_valid && first_in >= 0) begin
        int queued = 0;
        int starved = 0;
        for (int v = 0; v < NUM_VCS; v++) begin
          if (vc_queue[v].size() != 0) queued++;
          if (vc_queue[v].size() != 0 && credits[v] == 0) starved++;
        end
        if (queued == 0) idle_empty++;
        else if (starved == queued) idle_credit++;
        else idle_other++;
      end
    end
    $display("idle link cycles: %0d nothing queued, %0d no credit, %0d other", idle_empty,
             idle_credit, idle_other);
    $display("link: %0d flits in %0d cycles, output: %0d flits by cycle %0d, %0d messages", link_flits,
             last_in - first_in + 1, out_flits, last_out - first_in + 1,
             messages_last - messages_first);
    if (hot) begin
      if (last_in - first_in + 1 > messages_last - messages_first + 64)
        model.fail($sformatf("%0d messages in %0d cycles of link traffic",
                             messages_last - messages_first, last_in - first_in + 1));
      if (idle_credit + idle_other > 16)
        model.fail($sformatf("link idle %0d cycles with packets queued", idle_credit + idle_other));
    end else begin
      if (last_in - first_in + 1 > link_flits + 16)
        model.fail($sformatf(
                   "link carried %0d flits in %0d cycles", link_flits, last_in - first_in + 1));
      if (!disable_port && last_out - first_in + 1 > link_flits + 64 + 16)
        model.fail($sformatf("output sent %0d flits by cycle %0d", out_flits, last_out - first_in));
    end
  endtask

  // One flow sends back-to-back packets of two flits and then of three on its escape vc, one
  // flit per cycle. Each phase must keep the link and the port at one flit per cycle, which
  // needs the next head of the vc decided while the packet before it is still written.
  task automatic test_line_rate_short();
    int unsigned packets = 400;
    int unsigned sizes[2] = '{2, 3};
    int unsigned src = NODE_ID + 1;
    void'($value$plusargs("packets=%d", packets));
    ready_percent = 100;
    escape_percent = 0;
    foreach (sizes[phase]) begin
      longint offered = cycle + 8;
      longint first_in = -1;
      longint last_in = 0;
      longint first_out = -1;
      longint last_out = 0;
      longint link_flits = 0;
      longint out_flits = 0;
      int idle_empty = 0;
      int idle_credit = 0;
      for (int n = 0; n < packets; n++) begin
        tb_packet p = make(src, 1, sizes[phase]);
        p.force_escape = 1;
        p.delay = 2;
        p.earliest = offered + n * sizes[phase];
      end
      while (!stimulus_done() || (cycle - last_activity) < 100) begin
        @(posedge clk);
        if (drive_valid) begin
          if (first_in < 0) first_in = cycle;
          last_in = cycle;
          link_flits++;
        end else if (first_in >= 0 && !stimulus_done()) begin
          if (vc_queue[escape_vc(CLASS_W'(1))].size() == 0) idle_empty++;
          else idle_credit++;
        end
        if (axis.tvalid && axis.tready) begin
          if (first_out < 0) first_out = cycle;
          last_out = cycle;
          out_flits++;
        end
      end
      $display("%0d-flit packets: link %0d flits in %0d cycles (idle %0d empty, %0d no credit), output %0d flits in %0d cycles",
               sizes[phase], link_flits, last_in - first_in + 1, idle_empty, idle_credit,
               out_flits, last_out - first_out + 1);
      if (out_flits != packets * sizes[phase])
        model.fail($sformatf("%0d of %0d flits sent", out_flits, packets * sizes[phase]));
      if (last_in - first_in + 1 > link_flits + 16)
        model.fail($sformatf("link carried %0d flits of %0d-flit packets in %0d cycles", link_flits,
                             sizes[phase], last_in - first_in + 1));
      if (last_out - first_out + 1 > out_flits + 16)
        model.fail($sformatf("output sent %0d flits of %0d-flit packets in %0d cycles", out_flits,
                             sizes[phase], last_out - first_out + 1));
    end
  endtask

  // Two sources send one-flit packets to the port as fast as their space allows, so both keep
  // asking ahead and most chosen requests wait for the pool. Acknowledgements to the chosen
  // source then carry no wanted flag and those to the other source do, so the chosen source
  // keeps its lease until its grant arrives.
  task automatic test_wanted_other();
    int unsigned packets = 3000;
    void'($value$plusargs("packets=%d", packets));
    ready_percent = 100;
    max_delay = 4;
    escape_percent = 0;
    for (int n = 0; n < 2 * packets; n++) begin
      tb_packet p = make((n % 2 == 0) ? 1 : 2, 1, 1);
      p.force_escape = 1;
    end
    wait_drained(100);
    $display("%0d acknowledgements to the chosen source while its request waited, %0d wanted ones to the other",
             chosen_acks, other_wanted_acks);
    if (chosen_acks < 200 || other_wanted_acks < 200)
      model.fail("too few acknowledgements while a chosen request waited");
  endtask

  // One-flit packets of the four classes in turn, first held behind a stopped sink so that
  // every class queue fills, then drained with the sink ready every cycle. With equal weights
  // the reader changes class on most packets and must still send one flit every cycle from
  // the first beat after the release to the last.
  task automatic test_class_line_rate();
    int unsigned packets = 3000;
    int unsigned hold = 400;
    longint first_out = -1;
    longint last_out = -1;
    int unsigned out_flits = 0;
    int unsigned switches = 0;
    int unsigned queued_classes = 0;
    int last_cls = -1;
    int unsigned held = 0;
    longint held_out = -1;
    void'($value$plusargs("packets=%d", packets));
    void'($value$plusargs("hold=%d", hold));
    ready_percent = 100;
    max_delay = 4;
    escape_percent = 0;
    cfg.stall_limit = '1;
    sink_block = 1'b1;
    for (int n = 0; n < packets; n++) begin
      int unsigned src = (n / NUM_CLASSES) % (NODES - 1);
      tb_packet p = make((src >= NODE_ID) ? src + 1 : src, n % NUM_CLASSES, 1);
      p.force_escape = 1;
    end
    wait_cycles(hold);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (u_dut.u_reader.u_classes.count_q[c] != 0) queued_classes++;
    end
    if (queued_classes != NUM_CLASSES)
      model.fail($sformatf("%0d class queues hold packets at the release", queued_classes));
    for (int c = 0; c < NUM_CLASSES; c++) held += u_dut.u_reader.u_classes.count_q[c];
    sink_block = 1'b0;
    while (!stimulus_done() || (cycle - last_activity) < 100) begin
      @(posedge clk);
      if (axis.tvalid && axis.tready) begin
        m_tuser_t user = axis.tuser;
        if (first_out < 0) first_out = cycle;
        last_out = cycle;
        out_flits++;
        if (out_flits == held) held_out = cycle;
        if (last_cls >= 0 && int'(user.cls) != last_cls) switches++;
        last_cls = int'(user.cls);
      end
    end
    $display("output: %0d one-flit packets in %0d cycles from the release, %0d class changes",
             out_flits, last_out - first_out + 1, switches);
    if (out_flits != packets) model.fail($sformatf("%0d of %0d packets sent", out_flits, packets));
    // the packets held at the release leave one per cycle, and later ones come at the rate the
    // sources' space allows
    $display("%0d packets queued at the release left in %0d cycles", held, held_out - first_out + 1);
    if (held_out < 0 || held_out - first_out + 1 > held + 8)
      model.fail($sformatf("%0d queued packets took %0d cycles", held, held_out - first_out + 1));
    if (switches < out_flits / 2)
      model.fail($sformatf("only %0d class changes in %0d packets", switches, out_flits));
  endtask

  // Every double payload error is counted once, where it is first found: on the link, in the
  // landing payload RAM or in the store. A flit that arrives poisoned is not counted again.
  task automatic test_ecc_double();
    int unsigned rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    for (int unsigned round = 0; round < rounds; round++) begin
      tb_packet p;
      int unsigned kind;
      int unsigned place;
      int unsigned index;
      longint uncorrected_before;
      longint marked_before;
      int unsigned reports_before[8];
      string name;
      kind = round % 5;
      p = make($urandom_range(NODES - 1), $urandom_range(NUM_CLASSES - 1), $urandom_range(8, 2));
      index = $urandom_range(p.flits - 1, 1);
      p.poisoned = 1'b1;
      p.bad_index = int'(index);
      place = 5;
      case (kind)
        0: begin
          name = "link";
          p.link_double_at = int'(index);
        end
        1: begin
          name = "link, poisoned";
          p.link_double_at = int'(index);
          p.poison_at = int'(index);
          place = 0;
        end
        2, 3: begin
          name = (kind == 2) ? "payload RAM" : "store";
          upset_target = p;
          upset_index = int'(index);
          upset_in_store = (kind == 3);
          upset_applied = 1'b0;
          if (kind == 3) begin
            store_upsets++;
            place = 6;
          end
        end
        default: begin
          name = "poisoned, clean payload";
          p.poison_at = int'(index);
          p.bad_index = -1;
          place = 0;
        end
      endcase
      // clean traffic from other sources beside it
      for (int unsigned other = 0; other < 2; other++) begin
        void'(make((p.src + 1 + other) % NODES, $urandom_range(NUM_CLASSES - 1), random_len(12)));
      end
      uncorrected_before = counters[CNT_ECC_UNCORRECTED];
      marked_before = counters[CNT_TX_ERROR_PACKETS];
      reports_before = double_reports;
      if (place != 0) expect_uncorrected++;
      wait_drained(100);

      if ((kind == 2 || kind == 3) && !upset_applied)
        model.fail($sformatf("round %0d: %s upset of %s never applied", round, name, p.name()));
      upset_target = null;
      if (p.outcome != OUT_ERROR_DELIVERED)
        model.fail($sformatf("round %0d: %s ended as %s", round, p.name(), p.outcome.name()));
      if (counters[CNT_TX_ERROR_PACKETS] - marked_before != 1)
        model.fail($sformatf("round %0d: %0d error-marked packets", round,
                             counters[CNT_TX_ERROR_PACKETS] - marked_before));
      if (counters[CNT_ECC_UNCORRECTED] - uncorrected_before != longint'(place != 0))
        model.fail($sformatf("round %0d, %s error in flit %0d: ECC_UNCORRECTED counted %0d", round,
                             name, index, counters[CNT_ECC_UNCORRECTED] - uncorrected_before));
      for (int unsigned where = 5; where <= 6; where++) begin
        if (double_reports[where] - reports_before[where] != int'(where == place))
          model.fail($sformatf("round %0d, %s error: %0d double error reports with place %0d",
                               round, name, double_reports[where] - reports_before[where], where));
      end
    end
  endtask

  `include "tb_egress_fence.svh"
  `include "tb_egress_fence_cases.svh"
  `include "tb_egress_lost.svh"
  `include "tb_egress_lost_landing.svh"
  `include "tb_egress_order.svh"
  `include "tb_egress_follower.svh"
  `include "tb_egress_epoch.svh"

  // discard entered by port disable, or by a sink that stops behind a packet of source 3
  task automatic enter_discard(bit by_stall);
    if (by_stall) begin
      tb_packet held = make(3, 3, 12);
      held.droppable = 1'b1;
      sink_block = 1'b1;
    end else begin
      cfg.port_enable[NODE_ID] = 1'b0;
    end
    while (!u_dut.discard) @(posedge clk);
  endtask

  task automatic leave_discard();
    sink_block = 1'b0;
    cfg.port_enable[NODE_ID] = 1'b1;
    while (u_dut.discard) @(posedge clk);
  endtask

  // packets of the class not yet on the link, at the sources or in the network
  function automatic int unsigned queued_packets(int unsigned cls);
    int unsigned count = 0;
    for (int s = 0; s < NODES; s++) begin
      if (s % NUM_CLASSES == cls) count += source_queue[s].size();
    end
    foreach (network[i]) if (network[i].cls == cls) count++;
    for (int v = 2 * cls; v < 2 * cls + 2; v++) count += vc_queue[v].size();
    return count;
  endfunction

  // Every other source sends one class at full rate, so every class stays queued for the port
  // through the window, and the flits of each class are counted at the output. The classes
  // with traffic are +classes from +first, and +sink sets the sink ready rate.
  task automatic test_class_shares();
    int unsigned weights[NUM_CLASSES];
    int unsigned rate;
    int unsigned burst;
    int unsigned first = 0;
    int unsigned classes = NUM_CLASSES;
    int unsigned warmup = 3000;
    int unsigned window = 10000;
    int unsigned max_len = 39;
    int unsigned per_source;
    int unsigned weight_sum;
    bit active[NUM_CLASSES];
    longint base[NUM_CLASSES];
    longint flits[NUM_CLASSES];
    int unsigned least_queued[NUM_CLASSES];
    longint total;
    longint window_start;
    real remainder;
    real floor_share;
    real class0_limit;
    bit check_class0_floor;
    int unsigned idle_empty = 0;
    int unsigned idle_other = 0;
    int unsigned link_idle = 0;
    int unsigned link_empty = 0;
    foreach (weights[c]) weights[c] = cfg.class_weight[c];
    rate = cfg.c0_rate;
    burst = cfg.c0_burst;
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("classes=%d", classes));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("maxlen=%d", max_len));
    foreach (active[c]) active[c] = (c >= first) && (c < first + classes);
    // The class 0 floor needs a burst that covers the packet read ahead of a class 0 packet in
    // profile. Reserved packets are charged when the reader chooses them, like any other.
    check_class0_floor = active[0] && (real'(burst) >= max_len + real'(rate) / 256.0 * (max_len + 4));
    if ($test$plusargs("class0_floor") && !check_class0_floor)
      model.fail($sformatf("C0_BURST %0d too small for the class 0 floor", burst));
    ready_percent = 100;
    void'($value$plusargs("sink=%d", ready_percent));
    max_delay = 8;

    // enough flits per source to outlast the window at the full port rate
    per_source = 2 * (warmup + window) / (max_len / 2 + 1) * classes / (NODES - 1) + 20;
    for (int n = 0; n < per_source; n++) begin
      for (int s = 0; s < NODES; s++) begin
        if (s == NODE_ID || !active[s%NUM_CLASSES]) continue;
        void'(make(s, s % NUM_CLASSES, $urandom_range(max_len, 1)));
      end
    end

    wait_cycles(warmup);
    window_start = cycle;
    foreach (base[c]) base[c] = class_beats[c];
    foreach (least_queued[c]) least_queued[c] = queued_packets(c);
    repeat (window) begin
      @(posedge clk);
      if (!drive_valid) begin
        int queued = 0;
        for (int v = 0; v < NUM_VCS; v++) if (vc_queue[v].size() != 0) queued++;
        link_idle++;
        if (queued == 0) link_empty++;
      end
      if (!axis.tvalid) begin
        int unsigned held = 0;
        for (int c = 0; c < NUM_CLASSES; c++) held += u_dut.u_reader.u_classes.count_q[c];
        if (held == 0 && !u_dut.u_reader.current_q) idle_empty++;
        else idle_other++;
      end
      foreach (least_queued[c]) begin
        int unsigned queued = queued_packets(c);
        if (queued < least_queued[c]) least_queued[c] = queued;
      end
    end
    total = 0;
    foreach (flits[c]) begin
      flits[c] = class_beats[c] - base[c];
      total += flits[c];
    end

    $display("class 0 floor %0s", check_class0_floor ? "checked" : "not checked");
    $display("port idle %0d cycles of the window, %0d of them with no packet at the egress, link idle %0d cycles, %0d of them with nothing queued for it",
             idle_empty + idle_other, idle_empty, link_idle, link_empty);
    foreach (active[c]) begin
      if (active[c] && least_queued[c] == 0)
        model.fail($sformatf("class %0d ran out of packets in the window", c));
    end

    weight_sum = 0;
    foreach (active[c]) if (active[c]) weight_sum += weights[c];
    remainder = active[0] ? 1.0 - real'(rate) / 256.0 : 1.0;
    $display("C0_RATE %0d C0_BURST %0d weights %0d %0d %0d %0d, sink %0d%%, %0d flits in %0d cycles",
             rate, burst, weights[0], weights[1], weights[2], weights[3], ready_percent, total,
             window);
    if (real'(total) < 0.95 * window * ready_percent / 100.0)
      model.fail($sformatf("port carried %0d flits in %0d cycles", total, window));
    foreach (active[c]) begin
      real least;
      if (!active[c]) continue;
      if (weight_sum == 0) floor_share = 0.0;
      else floor_share = remainder * weights[c] / weight_sum;
      if (c == 0) floor_share += real'(rate) / 256.0;
      // One weighted round and the longest packet at each window edge, and the share of the
      // weighted tier that class 0 can take with its burst. A packet is charged when the reader
      // chooses it, at most one packet of each class ahead of its output, so reserved packets
      // need no term of their own.
      least = floor_share * total - weight_sum - 2 * max_len;
      if (c > 0 && active[0] && weight_sum != 0)
        least -= real'(weights[c]) / weight_sum * (burst + max_len);
      $display("class %0d: %0d flits, share %.4f, expected %.4f, floor %.0f, at least %0d packets queued",
               c, flits[c], real'(flits[c]) / total, floor_share, least, least_queued[c]);
      if ((c > 0 || check_class0_floor) && real'(flits[c]) < least)
        model.fail($sformatf("class %0d received %0d of %0d flits, below its floor %.0f", c, flits[c],
                             total, least));
      if (weights[c] == 0 && flits[c] > 2 * max_len)
        model.fail($sformatf("class %0d of weight 0 received %0d flits while every class had traffic",
                             c, flits[c]));
    end
    if (active[0]) begin
      class0_limit = real'(rate) / 256.0 * total + burst + max_len;
      if (weight_sum != 0) class0_limit += (real'(total) - class0_limit) * weights[0] / weight_sum;
      class0_limit += weight_sum + 2 * max_len;
      if (real'(flits[0]) > class0_limit)
        model.fail($sformatf("class 0 received %0d of %0d flits, above its profile and share (%.0f)",
                             flits[0], total, class0_limit));
    end
    wait_drained(400);
  endtask

  // Progress bound of the interface specification for a packet sent to the port, with the
  // hops of the mesh the bench stands for and the drain interval measured over the run.
  // The flits ahead are those sent up to the age window after it and not delivered when it
  // was sent.
  function automatic longint progress_deadline(tb_packet p);
    localparam int unsigned DIAMETER = MESH_X + MESH_Y - 2;
    int unsigned hops;
    int unsigned weight_sum = 0;
    int unsigned weight;
    int unsigned rate;
    longint ahead = 0;
    real factor;
    hops = ((p.src % MESH_X > NODE_ID % MESH_X) ? p.src % MESH_X - NODE_ID % MESH_X :
            NODE_ID % MESH_X - p.src % MESH_X) +
        ((p.src / MESH_X > NODE_ID / MESH_X) ? p.src / MESH_X - NODE_ID / MESH_X :
         NODE_ID / MESH_X - p.src / MESH_X);
    foreach (model.flow[k]) begin
      foreach (model.flow[k][i]) begin
        tb_packet q = model.flow[k][i];
        if (q == p || q.sent_cycle >= p.sent_cycle + 16 + 32 * DIAMETER) continue;
        if (q.last_beat_cycle >= 0 && q.last_beat_cycle <= p.sent_cycle) continue;
        ahead += q.flits;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) weight_sum += cfg.class_weight[c];
    weight = cfg.class_weight[p.cls];
    rate = cfg.c0_rate;
    factor = real'(weight_sum) / real'(weight);
    if (p.cls != 0) factor = factor * 256.0 / real'(256 - rate);
    return p.sent_cycle + 8 * hops + 256 + cfg.c0_burst + longint'($ceil(
        factor * drain_interval *
        (p.flits + ahead + STORE_FLITS + 128 + MAX_FLITS * (hops + 2))));
  endfunction

  // A 288-flit head among many short ones at a sink taking 90% of cycles. Its wait depends on
  // the share of its class, so it is checked against the progress bound and the longest wait
  // is printed.
  task automatic test_large_head();
    tb_packet big_heads[$];
    int unsigned worst = 0;
    longint least_margin = -1;
    int unsigned packets = 2500;
    void'($value$plusargs("packets=%d", packets));
    ready_percent = 90;
    max_delay = 30;
    // the bound needs STALL_LIMIT of at least 1088 drain intervals
    cfg.stall_limit = '1;
    for (int n = 0; n < packets; n++) begin
      int unsigned src = $urandom_range(NODES - 1);
      if (src == 1) src = 0;
      void'(make(src, $urandom_range(2), $urandom_range(20, 1)));
    end
    for (int n = 0; n < 6; n++) begin
      tb_packet p = make(1, 3, MAX_FRAME_BYTES / KEEP_W);
      p.earliest = 300 + n * 1500;
      big_heads.push_back(p);
    end
    wait_drained(400);
    if (drain_interval * 1088 > cfg.stall_limit)
      model.fail($sformatf("drain interval %0d too long for the progress bound", drain_interval));
    foreach (big_heads[i]) begin
      longint deadline;
      int unsigned wait_time;
      if (big_heads[i].last_beat_cycle < 0) begin
        model.fail($sformatf("%s not delivered", big_heads[i].name()));
        continue;
      end
      deadline = progress_deadline(big_heads[i]);
      wait_time = big_heads[i].first_beat_cycle - big_heads[i].head_cycle;
      if (wait_time > worst) worst = wait_time;
      if (least_margin < 0 || deadline - big_heads[i].last_beat_cycle < least_margin)
        least_margin = deadline - big_heads[i].last_beat_cycle;
      if (big_heads[i].last_beat_cycle > deadline)
        model.fail($sformatf("%s delivered at %0d, progress bound %0d", big_heads[i].name(),
                             big_heads[i].last_beat_cycle, deadline));
    end
    $display("288-flit heads: worst %0d cycles from landing to first beat, drain interval %0d, least margin to the progress bound %0d cycles",
             worst, drain_interval, least_margin);
  endtask

  // sink stops with the first beat of a packet held, traffic is discarded, then it returns
  task automatic test_stall();
    bit held_last = 1'b0;
    tb_packet held;
    longint started;
    void'($value$plusargs("held_last=%d", held_last));
    cfg.stall_limit = 200;
    ready_percent = 100;
    sink_block = 1'b1;
    held = make(3, 2, held_last ? 1 : 12);
    held.droppable = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < 120; n++) begin
      tb_packet p = make(n % NODES, n % NUM_CLASSES, 1 + (n * 5) % 30);
      p.droppable = 1'b1;
    end
    wait_cycles(3000);
    if (counters[CNT_STALL_EVENTS] != 1)
      model.fail($sformatf("%0d stall events", counters[CNT_STALL_EVENTS]));
    if (!stimulus_done()) model.fail("traffic for a dead port backed up");
    sink_block = 1'b0;
    wait_cycles(100);
    for (int n = 0; n < 120; n++) void'(make(n % NODES, n % NUM_CLASSES, 1 + (n * 7) % 30));
    wait_drained(300);
    if (held_last && held.outcome != OUT_DELIVERED)
      model.fail("held last beat did not complete its packet");
    if (!held_last && held.outcome != OUT_TRUNCATED)
      model.fail("held packet not closed by a closing beat");
    if (model.frames_truncated != (held_last ? 0 : 1))
      model.fail($sformatf("%0d closing beats", model.frames_truncated));
  endtask

  // port disabled with packets in flight, then enabled again
  task automatic test_disable();
    ready_percent = 80;
    for (int n = 0; n < 300; n++) begin
      tb_packet p = make($urandom_range(NODES - 1), $urandom_range(3), random_len(60));
      p.droppable = 1'b1;
    end
    wait_cycles(1500);
    cfg.port_enable[NODE_ID] = 1'b0;
    begin
      longint starved = 0;
      longint start = cycle;
      while (!stimulus_done() && cycle - start < 20000) begin
        @(posedge clk);
        // the port holds flits but returned no credit in this cycle
        begin
          int held = 0;
          for (int v = 0; v < NUM_VCS; v++) held += VC_DEPTH - credits[v];
          if (held != 0 && !link.credit_valid) starved++;
        end
      end
      if (!stimulus_done()) model.fail("traffic for a disabled port backed up");
      $display("disabled for %0d cycles, %0d without a credit while holding flits", cycle - start,
               starved);
      if (starved > 32) model.fail("discard did not keep up with the link");
    end
    cfg.port_enable[NODE_ID] = 1'b1;
    wait_cycles(100);
    for (int n = 0; n < 300; n++)
      void'(make($urandom_range(NODES - 1), $urandom_range(3), random_len(60)));
    wait_drained(400);
    if (counters[CNT_TX_DISCARDS] == 0) model.fail("nothing discarded while disabled");
  endtask

  // drop events, one-flit bypasses, and cycles in discard while the reader holds a bypassed
  // packet
  int unsigned drop_event_cycles = 0;
  int unsigned whole_bypasses = 0;
  int unsigned bypass_in_discard = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      if (stat.err_seen[ERR_EGRESS_DROP] || stat.err_seen[ERR_PORT_DISABLED]) drop_event_cycles++;
      if (u_dut.u_decide.bypass && u_dut.u_decide.select_last_q) whole_bypasses++;
      if (u_dut.discard && u_dut.u_reader.current_q && u_dut.u_reader.bypass_q)
        bypass_in_discard++;
    end
  end

  // One source sends 24 one-flit frames back to back, which its admission unit spaces up to
  // eight cycles apart, so many of them take the bypass. The port enters discard a few
  // cycles in, by port disable or by a short sink stop with a small stall limit
  // (+stall_entry=). Every packet must count exactly once, and only a retired one may raise
  // a drop event.
  task automatic test_one_flit_discard();
    int unsigned trials = 60;
    int unsigned stall_entry = 0;
    int unsigned mixed = 0;
    void'($value$plusargs("trials=%d", trials));
    void'($value$plusargs("stall_entry=%d", stall_entry));
    ready_percent = 100;
    max_delay = 2;
    if (stall_entry != 0) cfg.stall_limit = STALL_W'(stall_entry);
    for (int trial = 0; trial < trials; trial++) begin
      int unsigned src;
      int unsigned cls;
      int unsigned whole_before;
      longint packets_before;
      longint discards_before;
      int unsigned events_before;
      int unsigned delivered;
      longint packets_counted;
      longint discards_counted;
      int unsigned events;
      src = $urandom_range(NODES - 1);
      cls = $urandom_range(NUM_CLASSES - 1);
      whole_before = model.frames_whole;
      packets_before = counters[CNT_TX_PACKETS];
      discards_before = counters[CNT_TX_DISCARDS];
      events_before = drop_event_cycles;
      begin
        longint offered = cycle;
        for (int n = 0; n < 24; n++) begin
          tb_packet p = make(src, cls, 1);
          p.droppable = 1'b1;
          p.earliest = offered;
          offered += $urandom_range(8, 1);
        end
      end

      wait_cycles($urandom_range(30, 10));
      if (stall_entry != 0) begin
        sink_block = 1'b1;
        wait_cycles(stall_entry + $urandom_range(8));
        sink_block = 1'b0;
      end else begin
        cfg.port_enable[NODE_ID] = 1'b0;
        wait_cycles($urandom_range(70, 30));
        cfg.port_enable[NODE_ID] = 1'b1;
      end
      wait_drained(60);

      delivered = model.frames_whole - whole_before;
      packets_counted = counters[CNT_TX_PACKETS] - packets_before;
      discards_counted = counters[CNT_TX_DISCARDS] - discards_before;
      events = drop_event_cycles - events_before;
      if (packets_counted != delivered || discards_counted != 24 - delivered)
        model.fail($sformatf("trial %0d: %0d delivered and %0d retired of 24, counted %0d and %0d",
                             trial, delivered, 24 - delivered, packets_counted, discards_counted));
      if (events > 24 - delivered)
        model.fail($sformatf("trial %0d: %0d drop events for %0d retired packets", trial, events,
                             24 - delivered));
      if (delivered != 0 && delivered != 24) mixed++;
    end
    $display("%0d of %0d trials both delivered and retired, %0d one-flit bypasses, %0d cycles in discard beside one",
             mixed, trials, whole_bypasses, bypass_in_discard);
    if (mixed == 0) model.fail("no trial entered discard in mid-stream");
    if (bypass_in_discard == 0) model.fail("discard never met a bypassed packet in the reader");
  endtask

  // Reset in mid-traffic, then a head on the link in the first cycle after reset. With
  // +one_edge=1 rst_n is low for exactly one rising edge, as the reset rules allow.
  task automatic test_reset();
    tb_packet first;
    bit one_edge = 1'b0;
    void'($value$plusargs("one_edge=%d", one_edge));
    for (int n = 0; n < 300; n++) begin
      void'(make($urandom_range(NODES - 1), $urandom_range(3), random_len(40)));
    end
    wait_cycles(1200);
    if (one_edge) begin
      @(negedge clk);
      running = 1'b0;
      rst_n = 1'b0;
      drive_valid = 1'b0;
      axis.tready = 1'b0;
      space_out.ready = 1'b0;
      space_in.valid = 1'b0;
    end else begin
      running = 1'b0;
      rst_n <= 1'b0;
      drive_valid <= 1'b0;
      axis.tready <= 1'b0;
      repeat (2) @(posedge clk);
      repeat (4) begin
        @(posedge clk);
        if (axis.tvalid !== 1'b0 || link.credit_valid !== 1'b0 || space_out.valid !== 1'b0)
          model.fail("port active during reset");
      end
    end
    if (model.errors != 0) model.fail("errors before the reset");
    model = new(NODES, NODE_ID);
    for (int s = 0; s < MAX_NODES; s++) begin
      source_queue[s].delete();
      source_busy[s]   = 0;
      source_waited[s] = 0;
    end
    network.delete();
    foreach (ordered_arrival[k]) ordered_arrival[k] = -1;
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_queue[v].delete();
      vc_flit[v] = 0;
      credits[v] = VC_DEPTH;
    end
    for (int c = 0; c < NUM_COUNTERS; c++) counters[c] = 0;
    frame_beats.delete();
    frame_bytes.delete();
    wanted_loaded.delete();
    arrived.delete();
    space_in.valid = 1'b0;
    first = new(2, 1, 3);
    first.fill();
    model.send(first, cycle);
    first.vc = adaptive_vc(CLASS_W'(1));
    vc_queue[first.vc].push_back(first);
    // the engine lifts reset and drives the head on the same edge
    if (!one_edge) @(negedge clk);
    release_reset = 1'b1;
    reset_edge = one_edge;
    running = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (one_edge && (axis.tvalid !== 1'b0 || link.credit_valid !== 1'b0 || space_out.valid !== 1'b0))
      model.fail("port active after a one-edge reset");
    // the register block returns C0_BURST to its reset value at the same edge
    if (one_edge) cfg.c0_burst = C0_BURST_RESET;
    if (first.head_cycle != cycle || rst_n !== 1'b1)
      model.fail("head not on the link in the first cycle after reset");
    for (int n = 0; n < 300; n++) begin
      void'(make($urandom_range(NODES - 1), $urandom_range(3), random_len(40)));
    end
    wait_drained(400);
    if (first.outcome != OUT_DELIVERED) model.fail("head sent right after reset not delivered");
  endtask

  initial begin
    int unsigned mesh;
    int unsigned stall_limit;
    int unsigned setting;
    mesh = 4;
    void'($value$plusargs("mesh=%d", mesh));
    if (mesh == MESH_X) begin
      test = "random";
      seed = 1;
      void'($value$plusargs("test=%s", test));
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
      model = new(NODES, NODE_ID);
      cfg = '0;
      cfg.port_enable = {MAX_NODES{1'b1}} >> (MAX_NODES - NODES);
      cfg.stall_limit = STALL_LIMIT_RESET;
      cfg.gap_limit = GAP_LIMIT_RESET;
      cfg.class_weight = {NUM_CLASSES{WEIGHT_RESET}};
      cfg.c0_rate = C0_RATE_RESET;
      cfg.c0_burst = C0_BURST_RESET;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ($value$plusargs($sformatf("w%0d=%%d", c), setting)) cfg.class_weight[c] = WEIGHT_W'(setting);
      end
      if ($value$plusargs("rate=%d", setting)) cfg.c0_rate = RATE_W'(setting);
      if ($value$plusargs("burst=%d", setting)) cfg.c0_burst = BURST_W'(setting);
      ready_percent = 80;
      ack_ready_percent = 100;
      link_idle_percent = 0;
      escape_percent = 30;
      max_delay = 40;
      flip_percent = 0;
      sink_block = 1'b0;
      link_hold = 1'b0;
      watchdog = 400_000;
      void'($value$plusargs("ready=%d", ready_percent));
      void'($value$plusargs("ackready=%d", ack_ready_percent));
      void'($value$plusargs("idle=%d", link_idle_percent));
      void'($value$plusargs("escape=%d", escape_percent));
      void'($value$plusargs("delay=%d", max_delay));
      void'($value$plusargs("flip=%d", flip_percent));
      void'($value$plusargs("upset=%d", upset_percent));
      void'($value$plusargs("storeupset=%d", store_upset_percent));
      void'($value$plusargs("watchdog=%d", watchdog));
      stall_limit = STALL_LIMIT_RESET;
      void'($value$plusargs("stall=%d", stall_limit));
      cfg.stall_limit = STALL_W'(stall_limit);
      for (int s = 0; s < MAX_NODES; s++) begin
        source_busy[s]   = 0;
        source_waited[s] = 0;
      end
      foreach (ordered_arrival[k]) ordered_arrival[k] = -1;
      for (int v = 0; v < NUM_VCS; v++) begin
        credits[v] = VC_DEPTH;
        vc_flit[v] = 0;
      end
      flips_injected = 0;
      cycle = 0;
      last_activity = 0;
      apply_reset();
      running = 1'b1;
      case (test)
        "random": test_random();
        "latency": test_latency();
        "line_rate": test_line_rate();
        "line_rate_short": test_line_rate_short();
        "class_line_rate": test_class_line_rate();
        "successor_timing": test_successor_timing();
        "large_head": test_large_head();
        "class_shares": test_class_shares();
        "promote_then_output": test_promote_then_output();
        "acks_beside_decision": test_acks_beside_decision();
        "wait_discard": test_wait_discard();
        "acks": test_acks();
        "full_store": test_full_store();
        "dropped_waiting": test_dropped_waiting();
        "stall": test_stall();
        "disable": test_disable();
        "reset": test_reset();
        "stall_only_sink": test_stall_only_sink();
        "one_flit_discard": test_one_flit_discard();
        "ecc_double": test_ecc_double();
        "fence": test_fence();
        "fence_cases": test_fence_cases();
        "fence_waiting": test_fence_waiting();
        "fence_stall": test_fence_stall();
        "unfenced_reset": test_unfenced_reset();
        "out_of_order": test_out_of_order();
        "promote_chain": test_promote_chain();
        "behind_head": test_behind_head();
        "flow_reset_waiting": test_flow_reset_waiting();
        "discard_queues": test_discard_queues();
        "ack_grant_share": test_ack_grant_share();
        "wanted_other": test_wanted_other();
        "lost_descriptor": test_lost_descriptor();
        "lost_landing": test_lost_landing();
        "late_error_tail": test_late_error_tail();
        "wait_at_exit": test_wait_at_exit();
        "follower_latency": test_follower_latency();
        "duplicate_number": test_duplicate_number();
        "stale_head": test_stale_head();
        "stale_beside_promotion": test_stale_beside_promotion();
        "reset_at_decision": test_reset_at_decision();
        default: model.fail($sformatf("unknown test %s", test));
      endcase
      finish_test();
    end
  end

  task automatic finish_test();
    longint discards;
    model.close();
    if (frame_beats.size() != 0) model.fail("frame left open at the end");
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credits[v] != VC_DEPTH)
        model.fail($sformatf("vc %0d ends with %0d credits", v, credits[v]));
    end
    discards = model.packets() - model.frames_whole;
    if (counters[CNT_TX_PACKETS] != model.frames_whole)
      model.fail($sformatf(
                 "TX_PACKETS %0d, frames %0d", counters[CNT_TX_PACKETS], model.frames_whole));
    if (counters[CNT_TX_FLITS] != model.beats_with_data)
      model.fail($sformatf("TX_FLITS %0d, beats %0d", counters[CNT_TX_FLITS], model.beats_with_data
                 ));
    if (counters[CNT_TX_DISCARDS] != discards)
      model.fail($sformatf("TX_DISCARDS %0d, expected %0d", counters[CNT_TX_DISCARDS], discards));
    if (upset_percent != 0 && counters[CNT_ECC_CORRECTED] + counters[CNT_HDR_REPAIRS] == 0)
      model.fail($sformatf("%0d landing upsets and no correction counted", upsets));
    if (counters[CNT_ECC_UNCORRECTED] != expect_uncorrected)
      model.fail($sformatf("%0d uncorrectable errors counted, expected %0d",
                           counters[CNT_ECC_UNCORRECTED], expect_uncorrected));
    if (flip_percent == 0 && upset_percent == 0 && store_upset_percent == 0 &&
        counters[CNT_ECC_CORRECTED] != 0)
      model.fail("ECC corrections counted without injected errors");
    if ((flip_percent != 0 || upset_percent != 0) && ecc_reports[5] == 0)
      model.fail("no ecc report from the landing buffers");
    if (store_upset_percent != 0 && ecc_reports[6] == 0)
      model.fail($sformatf("%0d store upsets and no ecc report from the store", store_upsets));
    if (flip_percent != 0 && upset_percent == 0 && store_upset_percent == 0 &&
        counters[CNT_ECC_CORRECTED] + counters[CNT_HDR_REPAIRS] !=
        flips_injected)
      model.fail($sformatf(
                 "%0d corrections and repairs for %0d injected errors",
                 counters[CNT_ECC_CORRECTED] + counters[CNT_HDR_REPAIRS],
                 flips_injected
                 ));
    $display(
        "%s seed %0d mesh %0dx%0d: %0d packets, %0d whole frames, %0d truncated, %0d acks, %0d cycles",
        test, seed, MESH_X, MESH_Y, model.packets(), model.frames_whole, model.frames_truncated,
        model.acks_seen, cycle);
    $display("space: %0d requests (%0d ahead), %0d grants, %0d recalls, %0d wanted acks, largest lease %0d",
             model.requests_sent, model.requests_ahead, model.grants_seen, model.recalls_seen,
             model.wanted_acks, model.lease_most);
    $display("ecc: %0d corrected, %0d header repairs, %0d uncorrected, %0d upsets injected",
             counters[CNT_ECC_CORRECTED], counters[CNT_HDR_REPAIRS], counters[CNT_ECC_UNCORRECTED],
             upsets + store_upsets);
    $display("ecc reports: %0d from the landing buffers, %0d from the store", ecc_reports[5],
             ecc_reports[6]);
    if (model.errors != 0) begin
      $display("TEST FAILED: %0d error(s)", model.errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
