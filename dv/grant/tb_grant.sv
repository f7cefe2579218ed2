module tb_grant;
  import phk_pkg::*;

  localparam int unsigned NODES = 16;
  localparam int unsigned POOL = pool_pages(NODES);
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned DRAIN_CYCLES = 50000;
  localparam logic [NODE_W-1:0] NODE_ID = NODE_W'(5);
  // a request arriving in cycle t is seen by a choice that starts in cycle t + 2
  localparam int unsigned SEEN_DELAY = 2;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight;
  logic in_valid;
  space_msg_t in_msg;
  logic grant_valid;
  space_msg_t grant_msg;
  logic grant_taken;
  logic wanted;
  logic [$clog2(NODES)-1:0] chosen_source;
  logic wanted_sent;
  logic [$clog2(NODES)-1:0] wanted_source;
  logic protocol_valid;
  logic [DETAIL_W-1:0] protocol_detail;

  phk_space_if space_if ();

  assign space_if.valid = in_valid;
  assign space_if.msg = in_msg;

  phk_egress_grant #(
      .NODES(NODES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (NODE_ID),
      .class_weight   (class_weight),
      .space_in       (space_if),
      .grant_valid    (grant_valid),
      .grant_msg      (grant_msg),
      .grant_taken    (grant_taken),
      .wanted         (wanted),
      .chosen_source  (chosen_source),
      .wanted_sent    (wanted_sent),
      .wanted_source  (wanted_source),
      .protocol_valid (protocol_valid),
      .protocol_detail(protocol_detail)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // test settings
  string test_name;
  int unsigned seed;
  bit traffic_on;
  bit model_on;
  int unsigned msg_percent;
  int unsigned request_percent;
  int unsigned take_percent;
  int unsigned illegal_percent;
  int unsigned big_percent;
  bit class_by_source;
  bit requests_first;
  bit track_backlog;
  int unsigned recall_reply;
  int unsigned ack_percent;
  int unsigned ack_reply;

  // model of the grant unit, cycle by cycle
  typedef struct {
    bit     valid;
    int     cls;
    int     need;
    longint arrival;
  } pending_t;

  longint     cycle;
  int         m_pool;
  int         m_lease       [NODES];
  bit         m_recalled    [NODES];
  pending_t   m_pending     [NODES];
  int         m_quota       [NUM_CLASSES];
  int         m_class_ptr;
  int         m_source_ptr  [NUM_CLASSES];
  bit         m_chosen_valid;
  int         m_chosen_source;
  int         m_chosen_cls;
  int         m_chosen_need;
  bit         m_busy;
  longint     m_land;
  int         m_land_source;
  int         m_land_cls;
  bit         m_out_valid;
  space_msg_t m_out_msg;
  bit         m_protocol_valid;
  logic [DETAIL_W-1:0] m_protocol_detail;

  // results
  int unsigned grants;
  int unsigned grants_of_class[NUM_CLASSES];
  int unsigned protocol_events;
  int unsigned wanted_cycles;
  int unsigned choices_unweighted;
  int unsigned choices_unweighted_mixed;
  int unsigned refill_steps;
  int unsigned backlog_misses;
  int unsigned recalls;
  int unsigned recalls_to[NODES];
  int unsigned acks;
  int unsigned acks_to[NODES];
  int unsigned wanted_acks_to[NODES];
  int unsigned chosen_acks;
  int          granted_cls[$];
  int          granted_pages[$];
  bit          granted_backlogged[$];

  function automatic int weight(int c);
    return int'(class_weight[c]);
  endfunction

  function automatic bit seen(int s);
    return m_pending[s].valid && (m_pending[s].arrival + SEEN_DELAY <= cycle);
  endfunction

  function automatic int pick_source(int c);
    for (int i = 1; i <= NODES; i++) begin
      int s = (m_source_ptr[c] + i) % NODES;
      if (seen(s) && m_pending[s].cls == c) return s;
    end
    return -1;
  endfunction

  // detail of an unexpected message: origin, class, flow and pages flags, low kind bits
  function automatic logic [DETAIL_W-1:0] detail_of(space_msg_t msg);
    return {8'(msg.origin), 4'(msg.cls), 1'b0, 1'b1, msg.kind[1:0]};
  endfunction

  task automatic model_reset();
    m_pool = POOL;
    foreach (m_lease[s]) m_lease[s] = 0;
    foreach (m_recalled[s]) m_recalled[s] = 0;
    foreach (m_pending[s]) m_pending[s] = '{0, 0, 0, 0};
    foreach (m_quota[c]) m_quota[c] = 0;
    m_class_ptr = 0;
    foreach (m_source_ptr[c]) m_source_ptr[c] = NODES - 1;
    m_chosen_valid = 0;
    m_busy = 0;
    m_out_valid = 0;
    m_out_msg = '0;
    m_protocol_valid = 0;
    m_protocol_detail = '0;
  endtask

  // Choice as the specification orders it, over the requests seen when it starts. The
  // number of refill steps gives the cycle in which the unit takes the request.
  task automatic model_choose();
    int pick[NUM_CLASSES];
    bit any_seen;
    int chosen;
    int steps;
    any_seen = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pick[c] = pick_source(c);
      any_seen |= (pick[c] >= 0);
    end
    if (!any_seen) return;
    steps = 0;
    chosen = -1;
    forever begin
      bit waiting;
      bit jump;
      for (int i = 0; i < NUM_CLASSES; i++) begin
        int c = (m_class_ptr + i) % NUM_CLASSES;
        if (pick[c] >= 0 && weight(c) > 0 && m_quota[c] > 0) begin
          chosen = c;
          break;
        end
      end
      if (chosen >= 0) begin
        m_quota[chosen] -= m_pending[pick[chosen]].need;
        break;
      end
      waiting = 0;
      jump = 1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (pick[c] >= 0 && weight(c) > 0) begin
          waiting = 1;
          if (m_quota[c] + 8 * weight(c) > 0) jump = 0;
        end
      end
      if (!waiting) break;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        m_quota[c] += (jump ? 8 : 1) * weight(c);
        if (m_quota[c] > weight(c)) m_quota[c] = weight(c);
      end
      steps++;
      refill_steps++;
    end
    if (chosen < 0) begin
      for (int i = 1; i <= NUM_CLASSES; i++) begin
        int c = (m_class_ptr + i) % NUM_CLASSES;
        if (pick[c] >= 0) begin
          chosen = c;
          break;
        end
      end
      choices_unweighted++;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pick[c] >= 0 && weight(c) > 0 && weight(chosen) == 0) begin
        fail($sformatf("model chose class %0d of weight 0 beside class %0d", chosen, c));
      end
      if (pick[c] >= 0 && weight(c) == 0 && c != chosen) choices_unweighted_mixed++;
    end
    m_class_ptr = chosen;
    m_source_ptr[chosen] = pick[chosen];
    m_busy = 1;
    m_land = cycle + steps;
    m_land_source = pick[chosen];
    m_land_cls = chosen;
  endtask

  // outputs of the cycle against the model
  task automatic model_check();
    bit expect_wanted;
    if (grant_valid !== m_out_valid) begin
      fail($sformatf("cycle %0d: grant_valid %b, model %b", cycle, grant_valid, m_out_valid));
    end
    if (m_out_valid && grant_msg !== m_out_msg) begin
      fail($sformatf({"cycle %0d: %s to %0d class %0d pages %0d, ",
                      "model %s to %0d class %0d pages %0d"},
                     cycle, grant_msg.kind.name(), grant_msg.dest, grant_msg.cls, grant_msg.pages,
                     m_out_msg.kind.name(), m_out_msg.dest, m_out_msg.cls, m_out_msg.pages));
    end
    expect_wanted = m_chosen_valid && (m_pool < m_chosen_need);
    if (wanted !== expect_wanted) begin
      fail($sformatf("cycle %0d: wanted %b, model %b (pool %0d, need %0d)", cycle, wanted,
                     expect_wanted, m_pool, m_chosen_need));
    end
    if (m_chosen_valid && chosen_source !== $clog2(NODES)'(m_chosen_source)) begin
      fail($sformatf("cycle %0d: chosen source %0d, model %0d", cycle, chosen_source,
                     m_chosen_source));
    end
    if (protocol_valid !== m_protocol_valid) begin
      fail($sformatf("cycle %0d: protocol_valid %b, model %b", cycle, protocol_valid,
                     m_protocol_valid));
    end
    if (m_protocol_valid && protocol_detail !== m_protocol_detail) begin
      fail($sformatf("cycle %0d: protocol detail %h, model %h", cycle, protocol_detail,
                     m_protocol_detail));
    end
    if (!m_busy) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (int'(u_dut.quota_q[c]) != m_quota[c]) begin
          fail($sformatf("cycle %0d: quota of class %0d is %0d, model %0d", cycle, c,
                         int'(u_dut.quota_q[c]), m_quota[c]));
        end
      end
    end
    if (int'(u_dut.pool_free_q) != m_pool) begin
      fail($sformatf("cycle %0d: pool %0d, model %0d", cycle, u_dut.pool_free_q, m_pool));
    end
    for (int s = 0; s < NODES; s++) begin
      if (int'(u_dut.lease_q[s]) != m_lease[s]) begin
        fail($sformatf("cycle %0d: lease of %0d is %0d, model %0d", cycle, s, u_dut.lease_q[s],
                       m_lease[s]));
      end
      if (u_dut.pending_valid_q[s] !== m_pending[s].valid) begin
        fail($sformatf("cycle %0d: pending of %0d is %b, model %b", cycle, s,
                       u_dut.pending_valid_q[s], m_pending[s].valid));
      end
    end
    if (u_dut.chosen_valid_q !== m_chosen_valid) begin
      fail($sformatf("cycle %0d: chosen %b, model %b", cycle, u_dut.chosen_valid_q,
                     m_chosen_valid));
    end
    if (wanted) wanted_cycles++;
  endtask

  // state after the cycle, from its inputs
  task automatic model_step();
    bit fire;
    bit taken;
    bit free;
    int recall;
    int origin;
    bit known;
    bit unexpected;
    taken = m_out_valid && grant_taken;
    free = !m_out_valid || grant_taken;
    fire = m_chosen_valid && (m_pool >= m_chosen_need) && free;

    // a wanted acknowledgement reported in this cycle counts as a recall already made
    if (wanted_sent) m_recalled[wanted_source] = 1;

    // lowest source holding a lease, before this cycle's return
    recall = -1;
    if (m_chosen_valid && m_pool < m_chosen_need && free) begin
      for (int s = 0; s < NODES; s++) begin
        if (s != m_chosen_source && m_lease[s] > 0 && !m_recalled[s]) begin
          recall = s;
          break;
        end
      end
    end

    unexpected = 0;
    if (in_valid) begin
      origin = int'(in_msg.origin);
      known = origin < NODES;
      unexpected = 1;
      if (known && in_msg.kind == SPACE_REQUEST && in_msg.pages != 0
          && in_msg.pages <= MAX_COST_PAGES && !m_pending[origin].valid
          && !(m_chosen_valid && m_chosen_source == origin)) begin
        unexpected = 0;
        m_pending[origin] = '{1, int'(in_msg.cls), int'(in_msg.pages), cycle};
      end
      if (known && in_msg.kind == SPACE_RETURN && int'(in_msg.pages) <= m_lease[origin]) begin
        unexpected = 0;
        m_pool += int'(in_msg.pages);
        m_lease[origin] -= int'(in_msg.pages);
      end
    end
    m_protocol_valid = unexpected;
    m_protocol_detail = detail_of(in_msg);
    if (unexpected) protocol_events++;

    if (fire) begin
      m_pool -= m_chosen_need;
      m_lease[m_chosen_source] += m_chosen_need;
      m_out_valid = 1;
      m_out_msg.dest = NODE_W'(m_chosen_source);
      m_out_msg.origin = NODE_ID;
      m_out_msg.kind = SPACE_GRANT;
      m_out_msg.cls = CLASS_W'(m_chosen_cls);
      m_out_msg.pages = PAGE_W'(m_chosen_need);
      m_out_msg.wanted = 1'b0;
    end else if (recall >= 0) begin
      m_recalled[recall] = 1;
      m_out_valid = 1;
      m_out_msg.dest = NODE_W'(recall);
      m_out_msg.origin = NODE_ID;
      m_out_msg.kind = SPACE_RECALL;
      m_out_msg.cls = '0;
      m_out_msg.pages = '0;
      m_out_msg.wanted = 1'b0;
    end else if (taken) begin
      m_out_valid = 0;
    end

    // the choice reads the pending requests of the cycle, before this cycle's arrival
    if (fire) begin
      m_chosen_valid = 0;
    end else if (!m_chosen_valid) begin
      if (!m_busy) model_choose();
      if (m_busy && m_land == cycle) begin
        m_busy = 0;
        m_chosen_valid = 1;
        m_chosen_source = m_land_source;
        m_chosen_cls = m_land_cls;
        m_chosen_need = m_pending[m_land_source].need;
        m_pending[m_land_source].valid = 0;
        foreach (m_recalled[s]) m_recalled[s] = 0;
      end
    end
  endtask

  // sources as seen from the testbench
  bit          src_requested[NODES];
  int          src_lease    [NODES];
  space_msg_t  script       [$];

  function automatic space_msg_t make_msg(int origin, space_kind_e kind, int cls, int pages);
    space_msg_t msg;
    msg.dest = NODE_ID;
    msg.origin = NODE_W'(origin);
    msg.kind = kind;
    msg.cls = CLASS_W'(cls);
    msg.pages = PAGE_W'(pages);
    msg.wanted = 1'b0;
    return msg;
  endfunction

  function automatic void request(int s, int cls, int need);
    src_requested[s] = 1;
    script.push_back(make_msg(s, SPACE_REQUEST, cls, need));
  endfunction

  function automatic void give_back(int s, int pages);
    src_lease[s] -= pages;
    script.push_back(make_msg(s, SPACE_RETURN, 0, pages));
  endfunction

  function automatic int random_need();
    int roll = $urandom_range(99);
    if (roll < big_percent) return $urandom_range(MAX_COST_PAGES, 37);
    if (roll < big_percent + 25) return $urandom_range(36, 9);
    return $urandom_range(8, 1);
  endfunction

  // An illegal message from a random source: a second request, a need out of range, a
  // return above the lease, a kind the egress does not take (ACK, GRANT, RECALL or an
  // unused code), or an origin beyond NODES.
  function automatic space_msg_t illegal_msg();
    int s = $urandom_range(NODES - 1);
    case ($urandom_range(5))
      0: return make_msg(s, SPACE_REQUEST, $urandom_range(3), 0);
      1: return make_msg(s, SPACE_REQUEST, $urandom_range(3), $urandom_range(255, 73));
      2: return make_msg(s, SPACE_RETURN, 0, $urandom_range(255, POOL + 1));
      3: begin
        space_kind_e kinds[6] = '{SPACE_ACK, SPACE_GRANT, SPACE_RECALL, space_kind_e'(3'd5),
                                  space_kind_e'(3'd6), space_kind_e'(3'd7)};
        return make_msg(s, kinds[$urandom_range(5)], $urandom_range(3), 4);
      end
      4: return make_msg($urandom_range(63, NODES), SPACE_REQUEST, 0, 4);
      default: begin
        int busy;
        busy = -1;
        for (int i = 0; i < NODES; i++) if (m_pending[i].valid) busy = i;
        return make_msg((busy >= 0) ? busy : s, SPACE_REQUEST, 1, 3);
      end
    endcase
  endfunction

  // one message from the random sources, or none
  function automatic void random_traffic();
    int s;
    if (script.size() != 0) return;
    if (illegal_percent != 0 && $urandom_range(999) < illegal_percent) begin
      script.push_back(illegal_msg());
      return;
    end
    if (requests_first) begin
      int start = $urandom_range(NODES - 1);
      for (int i = 0; i < NODES; i++) begin
        s = (start + i) % NODES;
        if (!src_requested[s]) begin
          request(s, class_by_source ? s % NUM_CLASSES : $urandom_range(3), random_need());
          return;
        end
      end
    end
    if ($urandom_range(99) >= msg_percent) return;
    s = $urandom_range(NODES - 1);
    if (wanted && $urandom_range(1) == 1) begin
      int start = s;
      for (int i = 0; i < NODES; i++) begin
        if (src_lease[(start + i) % NODES] > 0) begin
          s = (start + i) % NODES;
          break;
        end
      end
    end
    if (!src_requested[s] && !requests_first && $urandom_range(99) < request_percent) begin
      request(s, class_by_source ? s % NUM_CLASSES : $urandom_range(3), random_need());
    end else if (src_lease[s] > 0) begin
      give_back(s, ($urandom_range(1) == 1) ? src_lease[s] : $urandom_range(src_lease[s], 1));
    end
  endfunction

  function automatic void sources_reset();
    foreach (src_requested[s]) src_requested[s] = 0;
    foreach (src_lease[s]) src_lease[s] = 0;
    foreach (recalls_to[s]) recalls_to[s] = 0;
    foreach (acks_to[s]) acks_to[s] = 0;
    foreach (wanted_acks_to[s]) wanted_acks_to[s] = 0;
    script.delete();
    ack_script.delete();
  endfunction

  // A grant counts as made with every class waiting when each class still has a request
  // outstanding beside the one granted.
  function automatic void take_grant();
    bit waiting[NUM_CLASSES];
    bit all_waiting;
    int dest = int'(grant_msg.dest);
    src_lease[dest] += int'(grant_msg.pages);
    src_requested[dest] = 0;
    grants++;
    grants_of_class[grant_msg.cls]++;
    granted_cls.push_back(int'(grant_msg.cls));
    granted_pages.push_back(int'(grant_msg.pages));
    foreach (waiting[c]) waiting[c] = 0;
    for (int s = 0; s < NODES; s++) begin
      if (src_requested[s]) waiting[s % NUM_CLASSES] = 1;
    end
    all_waiting = waiting[0] && waiting[1] && waiting[2] && waiting[3];
    granted_backlogged.push_back(all_waiting);
    if (track_backlog && !all_waiting) backlog_misses++;
  endfunction

  // A recalled source returns what it holds idle: all of it, nothing, or a random part
  // when the reply is random. A wanted acknowledgement is answered in the same way.
  function automatic void reply(int dest, int unsigned how);
    int pages;
    case (how)
      1: pages = src_lease[dest];
      2: case ($urandom_range(3))
        0, 1: pages = src_lease[dest];
        2: pages = (src_lease[dest] > 0) ? $urandom_range(src_lease[dest]) : 0;
        default: pages = 0;
      endcase
      default: pages = 0;
    endcase
    if (pages > 0) give_back(dest, pages);
  endfunction

  function automatic void take_recall();
    int dest = int'(grant_msg.dest);
    recalls++;
    recalls_to[dest]++;
    reply(dest, recall_reply);
  endfunction

  // Acknowledgements of the egress, formed as the decision unit forms them from the
  // outputs of the cycle in which they are taken. A wanted one is reported in the next
  // cycle.
  int ack_script[$];

  function automatic void acknowledge(int s);
    ack_script.push_back(s);
  endfunction

  task automatic send_ack();
    int dest;
    bit flag;
    if (ack_script.size() != 0) dest = ack_script.pop_front();
    else if (ack_percent != 0 && $urandom_range(99) < ack_percent) dest = $urandom_range(NODES - 1);
    else dest = -1;
    wanted_source <= $clog2(NODES)'((dest >= 0) ? dest : $urandom_range(NODES - 1));
    flag = (dest >= 0) && wanted && (dest != int'(chosen_source));
    wanted_sent <= flag;
    if (dest < 0) return;
    acks++;
    acks_to[dest]++;
    if (flag) wanted_acks_to[dest]++;
    if (wanted && dest == int'(chosen_source)) chosen_acks++;
    if (flag) reply(dest, ack_reply);
  endtask

  // clocked process: check, step the model, drive the next inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (model_on) model_check();
      if (grant_valid && grant_taken && grant_msg.kind == SPACE_GRANT) take_grant();
      if (grant_valid && grant_taken && grant_msg.kind == SPACE_RECALL) take_recall();
      model_step();
    end
    if (rst_n) begin
      send_ack();
    end else begin
      wanted_sent <= 1'b0;
      wanted_source <= '0;
    end
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");

    if (rst_n && traffic_on) random_traffic();
    if (script.size() != 0 && rst_n) begin
      in_valid <= 1'b1;
      in_msg <= script.pop_front();
    end else begin
      in_valid <= 1'b0;
      in_msg <= '0;
    end
    grant_taken <= ($urandom_range(99) < take_percent);
  end

  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    sources_reset();
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic bit all_requests_granted();
    for (int s = 0; s < NODES; s++) if (src_requested[s]) return 0;
    return !grant_valid;
  endfunction

  // stop requests, return every lease and wait until the pool is whole again
  task automatic drain();
    int unsigned waited;
    traffic_on = 0;
    waited = 0;
    while (!all_requests_granted() || script.size() != 0 || u_dut.pool_free_q != POOL) begin
      @(negedge clk);
      if (script.size() == 0) begin
        for (int s = 0; s < NODES; s++) begin
          if (src_lease[s] > 0) begin
            give_back(s, src_lease[s]);
            break;
          end
        end
      end
      if (++waited > DRAIN_CYCLES) fail("requests not granted while draining");
    end
    wait_cycles(4);
  endtask

  // Pages of every class over every window of grants made with all classes waiting,
  // against the lower bound w_c / W * G - (2 w_c + 499).
  task automatic check_shares();
    int n;
    int start;
    int total_weight;
    longint prefix[NUM_CLASSES][$];
    longint prefix_all[$];
    int windows;
    n = granted_cls.size();
    total_weight = 0;
    for (int c = 0; c < NUM_CLASSES; c++) total_weight += weight(c);
    for (int c = 0; c < NUM_CLASSES; c++) prefix[c].push_back(0);
    prefix_all.push_back(0);
    for (int i = 0; i < n; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        prefix[c].push_back(prefix[c][i] + ((granted_cls[i] == c) ? granted_pages[i] : 0));
      end
      prefix_all.push_back(prefix_all[i] + granted_pages[i]);
    end
    windows = 0;
    start = 0;
    while (start < n) begin
      int stop;
      if (!granted_backlogged[start]) begin
        start++;
        continue;
      end
      stop = start;
      while (stop < n && granted_backlogged[stop]) stop++;
      for (int i = start; i < stop; i++) begin
        for (int j = i + 1; j <= stop; j++) begin
          longint total = prefix_all[j] - prefix_all[i];
          for (int c = 0; c < NUM_CLASSES; c++) begin
            longint got = prefix[c][j] - prefix[c][i];
            real bound = real'(weight(c)) * real'(total) / real'(total_weight)
                - real'(2 * weight(c) + 499);
            if (real'(got) < bound) begin
              fail($sformatf("class %0d got %0d of %0d pages in grants %0d to %0d, bound %.1f",
                             c, got, total, i, j, bound));
            end
          end
          windows++;
        end
      end
      start = stop;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real share = real'(prefix[c][n]) / real'(prefix_all[n]);
      $display("class %0d weight %0d: %0d grants, %0d pages, share %.3f (weighted %.3f)", c,
               weight(c), grants_of_class[c], prefix[c][n], share,
               real'(weight(c)) / real'(total_weight));
    end
    $display("%0d windows checked over %0d grants, %0d grants without every class waiting",
             windows, n, backlog_misses);
    if (windows < 100000) fail("too few backlogged windows");
  endtask

  // snapshot of the unit, for messages that must change nothing
  typedef struct {
    int pool;
    int lease[NODES];
    logic [NODES-1:0] pending;
    int need[NODES];
    int cls[NODES];
    bit chosen;
    int chosen_source;
    int chosen_need;
  } snapshot_t;

  function automatic snapshot_t snap();
    snapshot_t shot;
    shot.pool = int'(u_dut.pool_free_q);
    for (int s = 0; s < NODES; s++) begin
      shot.lease[s] = int'(u_dut.lease_q[s]);
      shot.need[s] = int'(u_dut.pending_need_q[s]);
      shot.cls[s] = int'(u_dut.pending_cls_q[s]);
    end
    shot.pending = u_dut.pending_valid_q;
    shot.chosen = u_dut.chosen_valid_q;
    shot.chosen_source = int'(u_dut.chosen_source_q);
    shot.chosen_need = int'(u_dut.chosen_need_q);
    return shot;
  endfunction

  function automatic bit same(snapshot_t a, snapshot_t b);
    if (a.pool != b.pool || a.pending !== b.pending || a.chosen != b.chosen) return 0;
    if (a.chosen_source != b.chosen_source || a.chosen_need != b.chosen_need) return 0;
    for (int s = 0; s < NODES; s++) begin
      if (a.lease[s] != b.lease[s] || a.need[s] != b.need[s] || a.cls[s] != b.cls[s]) return 0;
    end
    return 1;
  endfunction

  // send one message that must be reported and leave the state as it was
  task automatic expect_unexpected(space_msg_t msg, string name);
    snapshot_t earlier;
    snapshot_t later;
    logic [DETAIL_W-1:0] detail;
    wait_cycles(4);
    earlier = snap();
    script.push_back(msg);
    // on the input after the next edge, reported after the one that follows
    @(negedge clk);
    if (protocol_valid) fail($sformatf("%s: reported too early", name));
    @(negedge clk);
    if (!protocol_valid) fail($sformatf("%s: not reported", name));
    detail = detail_of(msg);
    if (protocol_detail !== detail) begin
      fail($sformatf("%s: detail %h, expected %h", name, protocol_detail, detail));
    end
    @(negedge clk);
    if (protocol_valid) fail($sformatf("%s: reported for more than one cycle", name));
    later = snap();
    if (!same(later, earlier)) fail($sformatf("%s: state changed", name));
    $display("%s: reported with detail %h, state unchanged", name, detail);
  endtask

  task automatic wait_grant(int s, int pages);
    int unsigned waited = 0;
    while (!(grant_valid && grant_taken && grant_msg.kind == SPACE_GRANT)) begin
      @(negedge clk);
      if (++waited > 1000) fail($sformatf("no grant for source %0d", s));
    end
    if (int'(grant_msg.dest) != s || int'(grant_msg.pages) != pages) begin
      fail($sformatf("grant to %0d of %0d pages, expected %0d of %0d", grant_msg.dest,
                     grant_msg.pages, s, pages));
    end
    @(negedge clk);
  endtask

  // tests
  task automatic wait_all_granted(int unsigned limit);
    int unsigned waited = 0;
    while (!all_requests_granted()) begin
      @(negedge clk);
      if (++waited > limit) fail("requests not granted");
    end
  endtask

  // Sources 1 and 2 hold leases with nothing outstanding. Source 3's request does not
  // fit until both return their leases on the recall.
  task automatic test_recall_idle();
    take_percent = 100;
    recall_reply = 1;
    request(1, 0, 40);
    wait_grant(1, 40);
    request(2, 1, 30);
    wait_grant(2, 30);
    if (recalls != 0) fail("recall with nothing chosen");
    request(3, 2, 20);
    wait_grant(3, 20);
    for (int s = 0; s < NODES; s++) begin
      int expected = (s == 1 || s == 2) ? 1 : 0;
      if (recalls_to[s] != expected) begin
        fail($sformatf("%0d recalls to source %0d, %0d expected", recalls_to[s], s, expected));
      end
    end
    if (src_lease[1] != 0 || src_lease[2] != 0) fail("idle leases not returned");
    drain();
  endtask

  // Requests that fit the pool draw no recall, even while the output is held. A recall
  // waiting at the output when a return makes the chosen request fit is the last one.
  task automatic test_recall_fit();
    take_percent = 100;
    recall_reply = 0;
    request(1, 0, 30);
    wait_grant(1, 30);
    request(2, 1, 30);
    wait_grant(2, 30);
    take_percent = 40;
    for (int round = 0; round < 40; round++) begin
      for (int s = 3; s < 9; s++) request(s, s % NUM_CLASSES, 1 + (round + s) % 2);
      wait_all_granted(2000);
      for (int s = 3; s < 9; s++) give_back(s, src_lease[s]);
      wait_cycles(8);
    end
    if (recalls != 0) fail($sformatf("%0d recalls for requests that fit", recalls));
    if (wanted_cycles != 0) fail("wanted high for requests that fit");
    if (grants != 2 + 40 * 6) fail($sformatf("%0d grants", grants));
    give_back(1, 30);
    give_back(2, 30);
    // sources 1 to 6 hold 10 pages each and the pool 14
    take_percent = 100;
    for (int s = 1; s <= 6; s++) request(s, s % NUM_CLASSES, 10);
    wait_all_granted(2000);
    take_percent = 0;
    request(7, 0, 20);
    wait_cycles(50);
    if (!wanted) fail("a need of 20 fits a pool of 14");
    if (!(grant_valid && grant_msg.kind == SPACE_RECALL && grant_msg.dest == 1)) begin
      fail("no recall of source 1 at the output");
    end
    give_back(1, 6);
    wait_cycles(10);
    if (wanted) fail("a need of 20 does not fit a pool of 20");
    take_percent = 100;
    wait_grant(7, 20);
    wait_cycles(50);
    if (recalls != 1 || recalls_to[1] != 1) begin
      fail($sformatf("%0d recalls, only the one to source 1 expected", recalls));
    end
    drain();
  endtask

  // The chosen source holds a lease in use at its request and is never recalled.
  task automatic test_recall_chosen();
    take_percent = 100;
    recall_reply = 1;
    request(1, 0, 60);
    wait_grant(1, 60);
    request(2, 1, 10);
    wait_grant(2, 10);
    // pages of source 1 are all in use, so it returns nothing with its request
    request(1, 0, 40);
    wait_cycles(300);
    if (!wanted) fail("request of source 1 fits early");
    if (recalls_to[2] != 1) fail($sformatf("%0d recalls to source 2", recalls_to[2]));
    if (recalls_to[1] != 0) fail($sformatf("%0d recalls to the chosen source", recalls_to[1]));
    if (src_lease[2] != 0) fail("source 2 kept its lease");
    give_back(1, 26);
    wait_grant(1, 40);
    if (recalls_to[1] != 0) fail("recall to the chosen source");
    if (recalls != 1) fail($sformatf("%0d recalls, 1 expected", recalls));
    drain();
  endtask

  // Holders that keep their pages in use are recalled once for each chosen request.
  task automatic test_recall_once();
    take_percent = 100;
    recall_reply = 0;
    request(1, 0, 30);
    wait_grant(1, 30);
    request(2, 1, 30);
    wait_grant(2, 30);
    take_percent = 30;
    request(3, 2, 20);
    wait_cycles(500);
    if (recalls_to[1] != 1 || recalls_to[2] != 1 || recalls_to[3] != 0) begin
      fail($sformatf("recalls %0d, %0d, %0d to sources 1 to 3 in the first wait", recalls_to[1],
                     recalls_to[2], recalls_to[3]));
    end
    give_back(1, 6);
    wait_grant(3, 20);
    // pool 0: sources 1, 2 and 3 all hold leases when the next request is chosen
    request(4, 3, 10);
    wait_cycles(500);
    if (recalls_to[1] != 2 || recalls_to[2] != 2 || recalls_to[3] != 1 || recalls_to[4] != 0)
    begin
      fail($sformatf("recalls %0d, %0d, %0d, %0d to sources 1 to 4 in all", recalls_to[1],
                     recalls_to[2], recalls_to[3], recalls_to[4]));
    end
    if (recalls != 5) fail($sformatf("%0d recalls, 5 expected", recalls));
    give_back(3, 10);
    wait_grant(4, 10);
    drain();
  endtask

  // Source 1 is chosen with the pool empty while sources 1 and 2 hold leases. Its own
  // acknowledgements carry no wanted flag, so it keeps its lease, while source 2 is sent
  // wanted on every one of its acknowledgements and gives its lease back on the last.
  task automatic test_wanted_chosen();
    int unsigned pulses;
    take_percent = 100;
    recall_reply = 0;
    ack_reply = 0;
    request(1, 0, 40);
    wait_grant(1, 40);
    request(2, 1, 34);
    wait_grant(2, 34);
    request(1, 0, 20);
    wait_cycles(10);
    if (!(wanted && u_dut.chosen_source_q == 1)) fail("source 1 not chosen and waiting");
    pulses = 0;
    for (int i = 0; i < 40; i++) begin
      acknowledge(1 + i % 2);
      @(negedge clk);
      if (wanted_sent) begin
        pulses++;
        if (wanted_source != 2) fail($sformatf("wanted acknowledgement to %0d", wanted_source));
      end
    end
    wait_cycles(4);
    if (acks_to[1] != 20 || acks_to[2] != 20) fail("acknowledgements not all sent");
    if (wanted_acks_to[1] != 0) begin
      fail($sformatf("%0d wanted acknowledgements to the chosen source", wanted_acks_to[1]));
    end
    if (wanted_acks_to[2] != 20 || pulses != 20) begin
      fail($sformatf("%0d wanted acknowledgements to source 2, %0d reported",
                     wanted_acks_to[2], pulses));
    end
    if (u_dut.lease_q[1] != 40) fail("the chosen source gave lease back");
    // the chosen source would hand back all of its lease on a wanted flag
    ack_reply = 1;
    acknowledge(1);
    wait_cycles(10);
    if (u_dut.lease_q[1] != 40 || src_lease[1] != 40) fail("the chosen source gave lease back");
    acknowledge(2);
    wait_grant(1, 20);
    if (u_dut.lease_q[1] != 60 || u_dut.lease_q[2] != 0) begin
      fail($sformatf("leases %0d and %0d after the grant", u_dut.lease_q[1], u_dut.lease_q[2]));
    end
    if (wanted_acks_to[1] != 0) fail("wanted acknowledgement to the chosen source");
    $display("%0d acknowledgements to the chosen source while it waited, none wanted",
             chosen_acks);
    drain();
  endtask

  // Sources 1, 2 and 3 hold leases in use. Source 4 is chosen with the pool empty while the
  // output holds the RECALL to source 1, and wanted acknowledgements reach sources 2 and 3
  // in that time. Neither is recalled for that choice, and the next choice recalls them.
  task automatic test_wanted_recalls();
    take_percent = 100;
    recall_reply = 0;
    ack_reply = 0;
    request(1, 0, 30);
    wait_grant(1, 30);
    request(2, 1, 30);
    wait_grant(2, 30);
    request(3, 2, 14);
    wait_grant(3, 14);
    take_percent = 0;
    request(4, 3, 10);
    wait_cycles(10);
    if (!(wanted && grant_valid && grant_msg.kind == SPACE_RECALL && grant_msg.dest == 1)) begin
      fail("no recall of source 1 held at the output");
    end
    acknowledge(2);
    acknowledge(4);
    acknowledge(3);
    wait_cycles(10);
    if (wanted_acks_to[2] != 1 || wanted_acks_to[3] != 1 || wanted_acks_to[4] != 0) begin
      fail("wanted acknowledgements not sent to sources 2 and 3 alone");
    end
    take_percent = 100;
    wait_cycles(200);
    if (recalls_to[1] != 1 || recalls_to[2] != 0 || recalls_to[3] != 0 || recalls_to[4] != 0)
    begin
      fail($sformatf("recalls %0d, %0d, %0d, %0d to sources 1 to 4", recalls_to[1],
                     recalls_to[2], recalls_to[3], recalls_to[4]));
    end
    give_back(1, 10);
    wait_grant(4, 10);
    // a new choice clears the flags: every holder but the chosen source is recalled again
    request(5, 0, 10);
    wait_cycles(200);
    if (recalls_to[1] != 2 || recalls_to[2] != 1 || recalls_to[3] != 1 || recalls_to[4] != 1
        || recalls_to[5] != 0) begin
      fail($sformatf("recalls %0d, %0d, %0d, %0d, %0d to sources 1 to 5 in all", recalls_to[1],
                     recalls_to[2], recalls_to[3], recalls_to[4], recalls_to[5]));
    end
    give_back(4, 10);
    wait_grant(5, 10);
    // then random traffic with acknowledgements, against the model
    take_percent = 70;
    recall_reply = 2;
    ack_reply = 2;
    ack_percent = 60;
    big_percent = 40;
    traffic_on = 1;
    wait_cycles(30000);
    drain();
    $display("%0d acknowledgements, %0d to a chosen source that waits", acks, chosen_acks);
    if (chosen_acks < 200) fail("few acknowledgements to a chosen source that waits");
  endtask

  // A class of weight 0 is never charged for its choices, and quotas start at 0.
  task automatic test_quota_zero();
    int unsigned start;
    class_weight = {8'd4, 8'd4, 8'd4, 8'd0};
    take_percent = 100;
    recall_reply = 0;
    for (int i = 0; i < 10; i++) begin
      request(1, 0, MAX_COST_PAGES);
      wait_grant(1, MAX_COST_PAGES);
      if (u_dut.quota_q[0] != 0) begin
        fail($sformatf("quota of the weight 0 class is %0d after its choice",
                       int'(u_dut.quota_q[0])));
      end
      give_back(1, MAX_COST_PAGES);
      wait_cycles(4);
    end
    // with weight 4 the class needs one refill
    class_weight[0] = 8'd4;
    start = refill_steps;
    request(1, 0, MAX_COST_PAGES);
    wait_grant(1, MAX_COST_PAGES);
    if (refill_steps - start != 1) fail($sformatf("%0d refills", refill_steps - start));
    give_back(1, MAX_COST_PAGES);
    request(2, 1, 3);
    wait_grant(2, 3);
    if (u_dut.quota_q[1] != 1) fail("class 1 not charged");
    // no quota survives a reset
    do_reset(2);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (u_dut.quota_q[c] != 0) fail($sformatf("quota of class %0d is %0d after reset", c,
                                                int'(u_dut.quota_q[c])));
    end
    // then random traffic, with the quotas compared with the model
    traffic_on = 1;
    recall_reply = 2;
    class_weight = {8'd0, 8'd3, 8'd0, 8'd0};
    wait_cycles(10000);
    drain();
    if (choices_unweighted < 20) fail("weight 0 classes seldom served");
  endtask

  task automatic test_random();
    ack_percent = 50;
    traffic_on = 1;
    illegal_percent = 10;
    wait_cycles(40000);
    drain();
    if (grants < 1000) fail($sformatf("only %0d grants", grants));
    if (wanted_cycles < 1000) fail("wanted seldom high");
    if (protocol_events < 50) fail("too few illegal messages");
  endtask

  task automatic test_shares();
    class_by_source = 1;
    requests_first = 1;
    track_backlog = 1;
    msg_percent = 100;
    traffic_on = 1;
    while (grants < 2500) @(negedge clk);
    traffic_on = 0;
    if (backlog_misses > grants / 10) fail($sformatf("%0d grants not backlogged", backlog_misses));
    check_shares();
    drain();
  endtask

  // A large request waits for the pool while smaller ones, which would fit, wait behind it.
  task automatic test_hold();
    take_percent = 100;
    recall_reply = 0;
    request(1, 0, MAX_COST_PAGES);
    wait_grant(1, MAX_COST_PAGES);
    request(2, 1, MAX_COST_PAGES);
    wait_cycles(8);
    if (!wanted) fail("large request not chosen");
    for (int s = 3; s < 9; s++) request(s, s % NUM_CLASSES, 1 + s % 2);
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      if (grant_valid && grant_msg.kind == SPACE_GRANT) fail("a request overtook the chosen one");
      if (i == 200) give_back(1, 60);
    end
    if (!wanted) fail("chosen request fits early");
    give_back(1, 10);
    wait_grant(2, MAX_COST_PAGES);
    // the small requests follow once the leases come back
    drain();
    if (grants != 8) fail($sformatf("%0d grants, 8 expected", grants));
  endtask

  // wanted follows the fit of the chosen request to the cycle
  task automatic test_wanted();
    int unsigned rise;
    take_percent = 100;
    recall_reply = 0;
    request(1, 0, 70);
    wait_grant(1, 70);
    if (wanted) fail("wanted high with nothing chosen");
    // the pool holds 4 pages: a need of 4 fits, 5 does not
    request(2, 2, 4);
    wait_grant(2, 4);
    if (wanted) fail("wanted high for a request that fits exactly");
    request(3, 3, 5);
    rise = 0;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      if (wanted && rise == 0) rise = i;
    end
    if (rise == 0 || rise > 6) fail($sformatf("wanted rose %0d cycles after the request", rise));
    give_back(2, 4);
    wait_cycles(10);
    if (!wanted) fail("wanted fell with 4 of 5 pages in the pool");
    give_back(1, 1);
    // the return is on the input after the next edge and in the pool after the one after
    @(negedge clk);
    if (!wanted) fail("wanted fell before the return arrived");
    @(negedge clk);
    if (wanted) fail("wanted still high after the return");
    wait_grant(3, 5);
    // then random traffic, with wanted compared with the model in every cycle
    take_percent = 70;
    big_percent = 40;
    recall_reply = 2;
    traffic_on = 1;
    wait_cycles(30000);
    drain();
    if (wanted_cycles < 2000) fail("wanted seldom high");
  endtask

  task automatic test_unexpected();
    take_percent = 100;
    recall_reply = 0;
    request(1, 0, 70);
    wait_grant(1, 70);
    request(2, 1, 10);
    request(4, 2, 3);
    request(6, 3, 2);
    wait_cycles(10);
    // source 2 is chosen and waits, 4 and 6 are pending behind it
    if (!(u_dut.chosen_valid_q && u_dut.chosen_source_q == 2)) fail("source 2 not chosen");
    expect_unexpected(make_msg(2, SPACE_REQUEST, 1, 10), "request while chosen");
    expect_unexpected(make_msg(4, SPACE_REQUEST, 0, 7), "request while pending");
    expect_unexpected(make_msg(9, SPACE_REQUEST, 2, 0), "need 0");
    expect_unexpected(make_msg(9, SPACE_REQUEST, 2, MAX_COST_PAGES + 1), "need 73");
    expect_unexpected(make_msg(9, SPACE_REQUEST, 2, 255), "need 255");
    expect_unexpected(make_msg(9, SPACE_RETURN, 0, 1), "return without a lease");
    expect_unexpected(make_msg(1, SPACE_RETURN, 0, 71), "return above the lease");
    expect_unexpected(make_msg(1, SPACE_RETURN, 0, 255), "return of 255");
    expect_unexpected(make_msg(3, SPACE_ACK, 2, 4), "acknowledgement at the egress");
    expect_unexpected(make_msg(3, SPACE_GRANT, 1, 4), "grant at the egress");
    expect_unexpected(make_msg(3, SPACE_RECALL, 0, 0), "recall at the egress");
    expect_unexpected(make_msg(7, space_kind_e'(3'd7), 2, 4), "kind 7");
    expect_unexpected(make_msg(NODES, SPACE_REQUEST, 0, 4), "request from beyond NODES");
    expect_unexpected(make_msg(63, SPACE_RETURN, 0, 0), "return from beyond NODES");
    // legal edges: a return of the whole lease and a need of 72 are taken
    give_back(1, 70);
    wait_grant(2, 10);
    wait_grant(4, 3);
    wait_grant(6, 2);
    give_back(2, 10);
    give_back(4, 3);
    give_back(6, 2);
    request(9, 0, MAX_COST_PAGES);
    wait_grant(9, MAX_COST_PAGES);
    if (protocol_events != 14) fail($sformatf("%0d reports, 14 expected", protocol_events));
    drain();
  endtask

  // classes of weight 0 only when no weighted class has a request seen
  task automatic test_weight_zero();
    traffic_on = 1;
    big_percent = 5;
    wait_cycles(30000);
    drain();
    if (choices_unweighted < 50) fail("weight 0 classes seldom served");
    if (choices_unweighted_mixed < 200) fail("weight 0 classes seldom passed over");
    $display("%0d choices of weight 0 classes, %0d passes over them", choices_unweighted,
             choices_unweighted_mixed);
    // every class of weight 0: plain round robin over classes
    class_weight = '0;
    do_reset(3);
    traffic_on = 1;
    wait_cycles(10000);
    drain();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (grants_of_class[c] < 50) fail($sformatf("class %0d of weight 0 starved", c));
    end
  endtask

  // reset with requests pending, one chosen and a grant waiting to be taken
  task automatic test_reset();
    traffic_on = 1;
    take_percent = 30;
    big_percent = 30;
    for (int round = 0; round < 12; round++) begin
      int unsigned hits = 0;
      wait_cycles($urandom_range(3000, 500));
      while (!(grant_valid && u_dut.chosen_valid_q && u_dut.pending_valid_q != '0)) begin
        @(negedge clk);
        if (++hits > 20000) fail("no busy moment to reset in");
      end
      do_reset($urandom_range(4, 1));
      if (grant_valid || wanted || protocol_valid) fail("outputs not cleared by reset");
      if (u_dut.pool_free_q != POOL) fail("pool not whole after reset");
      for (int s = 0; s < NODES; s++) begin
        if (u_dut.lease_q[s] != 0) fail("lease kept over reset");
      end
      if (u_dut.pending_valid_q != '0 || u_dut.chosen_valid_q) fail("request kept over reset");
      traffic_on = 1;
    end
    wait_cycles(2000);
    drain();
    if (grants < 200) fail("too few grants");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_on = !$test$plusargs("nomodel");
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_msg = '0;
    grant_taken = 1'b0;
    wanted_sent = 1'b0;
    wanted_source = '0;
    cycle = 0;
    traffic_on = 0;
    msg_percent = 60;
    request_percent = 40;
    take_percent = 80;
    illegal_percent = 0;
    big_percent = 15;
    class_by_source = 0;
    requests_first = 0;
    track_backlog = 0;
    recall_reply = 2;
    ack_percent = 0;
    ack_reply = 2;
    class_weight = {8'd4, 8'd4, 8'd4, 8'd4};
    case (test_name)
      "random": class_weight = {8'($urandom_range(20, 1)), 8'($urandom_range(20, 1)),
                                8'($urandom_range(20, 1)), 8'($urandom_range(20, 1))};
      "shares": class_weight = (seed % 2 == 1) ? {8'd8, 8'd4, 8'd2, 8'd1}
                                               : {8'd200, 8'd90, 8'd40, 8'd3};
      "weight_zero": class_weight = (seed % 2 == 1) ? {8'd0, 8'd5, 8'd0, 8'd2}
                                                    : {8'd9, 8'd0, 8'd1, 8'd0};
      default: ;
    endcase
    $display("test %s seed %0d weights %0d %0d %0d %0d", test_name, seed, class_weight[0],
             class_weight[1], class_weight[2], class_weight[3]);
    do_reset(4);
    case (test_name)
      "random": test_random();
      "shares": test_shares();
      "hold": test_hold();
      "wanted": test_wanted();
      "unexpected": test_unexpected();
      "weight_zero": test_weight_zero();
      "reset": test_reset();
      "recall_idle": test_recall_idle();
      "recall_fit": test_recall_fit();
      "recall_chosen": test_recall_chosen();
      "recall_once": test_recall_once();
      "quota_zero": test_quota_zero();
      "wanted_chosen": test_wanted_chosen();
      "wanted_recalls": test_wanted_recalls();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d grants, %0d recalls, %0d reports, %0d cycles with wanted, %0d refill steps",
             grants, recalls, protocol_events, wanted_cycles, refill_steps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
