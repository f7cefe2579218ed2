module tb_ack;
  import phk_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned TAG_W = CLASS_W + PAGE_W + 1;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned DRAIN_CYCLES = 50;
  localparam int LOCAL = int'(PORT_LOCAL);
  localparam int EAST = int'(PORT_EAST);
  localparam int WEST = int'(PORT_WEST);
  localparam int NORTH = int'(PORT_NORTH);
  localparam int SOUTH = int'(PORT_SOUTH);

  // local endpoints of a node
  localparam int ADMIT = 0;
  localparam int EGRESS = 1;
  localparam int ENDPOINTS = 2;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // link signals of every router, indexed by node and port
  logic       in_valid  [NODES] [NUM_PORTS];
  logic       in_ready  [NODES] [NUM_PORTS];
  space_msg_t in_msg    [NODES] [NUM_PORTS];
  logic       out_valid [NODES] [NUM_PORTS];
  logic       out_ready [NODES] [NUM_PORTS];
  space_msg_t out_msg   [NODES] [NUM_PORTS];

  // endpoints, driven and sampled by the testbench
  logic       send_valid[NODES] [ENDPOINTS];
  logic       send_ready[NODES] [ENDPOINTS];
  space_msg_t send_msg  [NODES] [ENDPOINTS];
  logic       recv_valid[NODES] [ENDPOINTS];
  logic       recv_ready[NODES] [ENDPOINTS];
  space_msg_t recv_msg  [NODES] [ENDPOINTS];

  for (genvar node = 0; node < NODES; node++) begin : gen_node
    phk_space_if in_if[NUM_PORTS] ();
    phk_space_if out_if[NUM_PORTS] ();
    phk_space_if admit_if ();
    phk_space_if egress_if ();

    for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
      assign in_if[port].valid     = in_valid[node][port];
      assign in_if[port].msg       = in_msg[node][port];
      assign in_ready[node][port]  = in_if[port].ready;
      assign out_valid[node][port] = out_if[port].valid;
      assign out_msg[node][port]   = out_if[port].msg;
      assign out_if[port].ready    = out_ready[node][port];
    end

    assign admit_if.valid = send_valid[node][ADMIT];
    assign admit_if.msg = send_msg[node][ADMIT];
    assign send_ready[node][ADMIT] = admit_if.ready;
    assign send_ready[node][EGRESS] = in_ready[node][LOCAL];

    assign recv_valid[node][ADMIT] = out_valid[node][LOCAL];
    assign recv_msg[node][ADMIT] = out_msg[node][LOCAL];
    assign recv_valid[node][EGRESS] = egress_if.valid;
    assign recv_msg[node][EGRESS] = egress_if.msg;
    assign egress_if.ready = recv_ready[node][EGRESS];

    phk_ack_router #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y)
    ) u_router (
        .clk       (clk),
        .rst_n     (rst_n),
        .node_id   (NODE_W'(node)),
        .in_port   (in_if),
        .out_port  (out_if),
        .from_admit(admit_if),
        .to_egress (egress_if)
    );
  end

  function automatic int neighbour(int node, int port);
    int x = node % MESH_X;
    int y = node / MESH_X;
    case (port)
      EAST:    return (x + 1 < MESH_X) ? node + 1 : -1;
      WEST:    return (x > 0) ? node - 1 : -1;
      NORTH:   return (y + 1 < MESH_Y) ? node + MESH_X : -1;
      SOUTH:   return (y > 0) ? node - MESH_X : -1;
      default: return -1;
    endcase
  endfunction

  function automatic int opposite(int port);
    case (port)
      EAST:    return WEST;
      WEST:    return EAST;
      NORTH:   return SOUTH;
      default: return NORTH;
    endcase
  endfunction

  // dimension order written out from the coordinates
  function automatic int xy_port(int node, int dest);
    int x = node % MESH_X;
    int y = node / MESH_X;
    int dest_x = dest % MESH_X;
    int dest_y = dest / MESH_X;
    if (dest_x > x) return EAST;
    if (dest_x < x) return WEST;
    if (dest_y > y) return NORTH;
    if (dest_y < y) return SOUTH;
    return LOCAL;
  endfunction

  // the endpoint that a kind is addressed to
  function automatic int endpoint_of(space_kind_e kind);
    return (kind == SPACE_REQUEST || kind == SPACE_RETURN) ? EGRESS : ADMIT;
  endfunction

  // mesh wiring
  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        int other;
        other = neighbour(node, port);
        if (port == LOCAL) begin
          in_valid[node][port]  = send_valid[node][EGRESS];
          in_msg[node][port]    = send_msg[node][EGRESS];
          out_ready[node][port] = recv_ready[node][ADMIT];
        end else if (other < 0) begin
          in_valid[node][port]  = 1'b0;
          in_msg[node][port]    = '0;
          out_ready[node][port] = 1'b1;
        end else begin
          in_valid[node][port]  = out_valid[other][opposite(port)];
          in_msg[node][port]    = out_msg[other][opposite(port)];
          out_ready[node][port] = in_ready[other][opposite(port)];
        end
      end
    end
  end

  // test settings, per sending endpoint where they differ
  string       test_name;
  int unsigned seed;
  int unsigned per_node      [ENDPOINTS];
  int unsigned rate          [ENDPOINTS];
  int          hotspot       [ENDPOINTS];
  int unsigned own_percent;
  int unsigned ready_percent;
  bit          any_kind;
  bit          spread;

  // saturation of one output
  localparam real MIN_HOT_RATE = 0.99;
  localparam real MIN_SHARE = 0.9;
  int          hot_output;
  int          hot_source;
  bit          fixed_shares;
  real         share         [NODES];
  int unsigned window_count  [NODES];
  int unsigned window_start;
  int unsigned window_end;

  typedef struct {
    space_msg_t  msg;
    int unsigned offered;
  } sent_t;

  // Messages from one endpoint to one endpoint keep their order, so each pair has a queue.
  // Tags count per source node and destination across both sending endpoints, so at most
  // one queue head can match an arrival.
  sent_t       expected      [NODES] [ENDPOINTS] [NODES] [ENDPOINTS][$];
  int unsigned tag_count     [NODES] [NODES];
  int unsigned generated     [NODES] [ENDPOINTS];
  int unsigned received      [NODES] [ENDPOINTS];
  int unsigned kind_seen     [5];
  int unsigned total_sent;
  int unsigned total_seen;
  int unsigned hops;
  int unsigned cycle;
  int unsigned done_cycle;
  int unsigned stalled_cycles;
  int unsigned max_wait;

  function automatic space_msg_t make_msg(int src, int dest, space_kind_e kind, int unsigned tag);
    space_msg_t msg;
    msg.dest = NODE_W'(dest);
    msg.origin = NODE_W'(src);
    msg.kind = kind;
    {msg.cls, msg.pages, msg.wanted} = TAG_W'(tag);
    return msg;
  endfunction

  function automatic space_kind_e pick_kind(int endpoint);
    if (any_kind) return space_kind_e'($urandom_range(4));
    if (endpoint == ADMIT) return ($urandom_range(1) != 0) ? SPACE_REQUEST : SPACE_RETURN;
    case ($urandom_range(2))
      0: return SPACE_ACK;
      1: return SPACE_GRANT;
      default: return SPACE_RECALL;
    endcase
  endfunction

  function automatic int pick_dest(int node, int endpoint);
    if (hotspot[endpoint] >= 0) return hotspot[endpoint];
    if ($urandom_range(99) < own_percent) return node;
    return int'($urandom_range(NODES - 1));
  endfunction

  // Round robin splits an output evenly among its inputs that carry hot traffic, so each
  // source gets the product of those splits along its path while every source is backlogged.
  function automatic void find_shares();
    logic [NUM_PORTS:0] feeds[NODES][NUM_PORTS+1];
    int hot;
    hot_source = 1 - hot_output;
    hot = hotspot[hot_source];
    for (int node = 0; node < NODES; node++) begin
      for (int out = 0; out <= NUM_PORTS; out++) feeds[node][out] = '0;
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int source = 0; source < NODES; source++) begin
        int node = source;
        int in = (hot_source == ADMIT) ? NUM_PORTS : LOCAL;
        if (pass == 1) share[source] = 1.0;
        forever begin
          int out = xy_port(node, hot);
          if (out == LOCAL && hot_output == EGRESS) out = NUM_PORTS;
          if (pass == 0) feeds[node][out][in] = 1'b1;
          else share[source] = share[source] / real'($countones(feeds[node][out]));
          if (node == hot) break;
          node = neighbour(node, out);
          in = opposite(out);
        end
      end
    end
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    per_node = '{2000, 2000};
    rate = '{40, 40};
    hotspot = '{-1, -1};
    own_percent = 0;
    ready_percent = 100;
    any_kind = 1'b0;
    spread = 1'b1;
    hot_output = -1;
    hot_source = -1;
    fixed_shares = 1'b1;
    case (test_name)
      "random": ;
      "backpressure": ready_percent = 60;
      "saturate": rate = '{100, 100};
      "hotspot": begin
        hotspot = '{5, 5};
        ready_percent = 70;
        rate = '{30, 30};
        spread = 1'b0;
      end
      "any_kind": begin
        any_kind = 1'b1;
        rate = '{50, 50};
        ready_percent = 80;
      end
      "own_node": begin
        own_percent = 50;
        rate = '{50, 50};
      end
      "saturate_egress": begin
        hotspot[ADMIT] = 5;
        rate = '{100, 0};
        per_node[EGRESS] = 0;
        hot_output = EGRESS;
        spread = 1'b0;
      end
      "saturate_admit": begin
        hotspot[EGRESS] = 5;
        rate = '{0, 100};
        per_node[ADMIT] = 0;
        hot_output = ADMIT;
        spread = 1'b0;
      end
      "saturate_mixed": begin
        hotspot[ADMIT] = 5;
        rate = '{100, 40};
        hot_output = EGRESS;
        spread = 1'b0;
        fixed_shares = 1'b0;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (hot_output >= 0) find_shares();
  end

  // reset
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Every source is backlogged from the first hot delivery until some source has offered
  // its last message, and the output must then take one message per cycle.
  task automatic check_window();
    int unsigned length;
    int unsigned count;
    real         rate_seen;
    length = window_end - window_start;
    count = 0;
    for (int source = 0; source < NODES; source++) begin
      count += window_count[source];
      if (fixed_shares) begin
        $display("source %0d: %0d messages, %0.1f expected", source, window_count[source],
                 share[source] * real'(length));
        if (real'(window_count[source]) < MIN_SHARE * share[source] * real'(length)) begin
          fail($sformatf("source %0d had %0d messages in %0d saturated cycles, below its share",
                         source, window_count[source], length));
        end
      end
    end
    rate_seen = real'(count) / real'(length);
    $display("hot output took %0d messages in %0d saturated cycles, %0.3f per cycle", count,
             length, rate_seen);
    if (rate_seen < MIN_HOT_RATE) begin
      fail($sformatf("hot output took %0.3f messages per cycle", rate_seen));
    end
  endtask

  // the sums that end a test
  task automatic finish_test();
    for (int node = 0; node < NODES; node++) begin
      for (int endpoint = 0; endpoint < ENDPOINTS; endpoint++) begin
        if (recv_valid[node][endpoint]) fail("message left over after the last delivery");
        if (send_valid[node][endpoint]) fail("message offered after the last one was counted");
        if (spread && received[node][endpoint] == 0) begin
          fail($sformatf("endpoint %0d of node %0d received nothing", endpoint, node));
        end
      end
    end
    for (int kind = 0; kind < 5; kind++) begin
      int sender;
      sender = 1 - endpoint_of(space_kind_e'(kind));
      if (kind_seen[kind] == 0 && (any_kind || per_node[sender] != 0)) begin
        fail($sformatf("no message of kind %0d delivered", kind));
      end
    end
    $display("delivered %0d messages over %0d hops in %0d cycles, %0d source stall cycles",
             total_seen, hops, cycle, stalled_cycles);
    $display("kinds delivered: %0d ack, %0d grant, %0d request, %0d return, %0d recall",
             kind_seen[0], kind_seen[1], kind_seen[2], kind_seen[3], kind_seen[4]);
    $display("longest wait from offer to delivery %0d cycles", max_wait);
    if (hot_output >= 0) check_window();
    $display("TEST PASSED");
    $finish;
  endtask

  // sources, sinks and link monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        for (int endpoint = 0; endpoint < ENDPOINTS; endpoint++) begin
          send_valid[node][endpoint] <= 1'b0;
          send_msg[node][endpoint]   <= '0;
          recv_ready[node][endpoint] <= 1'b0;
          generated[node][endpoint] = 0;
          received[node][endpoint] = 0;
          for (int dest = 0; dest < NODES; dest++) begin
            for (int target = 0; target < ENDPOINTS; target++) begin
              expected[node][endpoint][dest][target].delete();
            end
          end
        end
        for (int dest = 0; dest < NODES; dest++) tag_count[node][dest] = 0;
      end
      kind_seen = '{default: 0};
      total_sent = 0;
      total_seen = 0;
      hops = 0;
      cycle = 0;
      done_cycle = 0;
      stalled_cycles = 0;
      max_wait = 0;
      window_start = 0;
      window_end = 0;
      for (int node = 0; node < NODES; node++) window_count[node] = 0;
    end else begin
      cycle++;

      // A late duplicate would find no queue head to match, so the mesh runs on for a
      // while after the last delivery.
      if (done_cycle == 0 && total_seen == total_sent && total_sent ==
          NODES * (per_node[ADMIT] + per_node[EGRESS])) begin
        done_cycle = cycle;
      end
      if (done_cycle != 0 && cycle == done_cycle + DRAIN_CYCLES) finish_test();

      // local sources
      for (int node = 0; node < NODES; node++) begin
        for (int endpoint = 0; endpoint < ENDPOINTS; endpoint++) begin
          logic taken;
          taken = send_valid[node][endpoint] && send_ready[node][endpoint];
          if (send_valid[node][endpoint] && !taken) stalled_cycles++;
          if ((!send_valid[node][endpoint] || taken) &&
              generated[node][endpoint] < per_node[endpoint] &&
              $urandom_range(99) < rate[endpoint]) begin
            int          dest;
            space_kind_e kind;
            space_msg_t  msg;
            dest = pick_dest(node, endpoint);
            kind = pick_kind(endpoint);
            msg = make_msg(node, dest, kind, tag_count[node][dest]);
            tag_count[node][dest]++;
            send_valid[node][endpoint] <= 1'b1;
            send_msg[node][endpoint]   <= msg;
            expected[node][endpoint][dest][endpoint_of(kind)].push_back('{msg, cycle + 1});
            generated[node][endpoint]++;
            total_sent++;
            if (endpoint == hot_source && window_end == 0 &&
                generated[node][endpoint] == per_node[endpoint]) begin
              window_end = cycle;
            end
          end else if (taken) begin
            send_valid[node][endpoint] <= 1'b0;
          end
        end
      end

      // local sinks
      for (int node = 0; node < NODES; node++) begin
        for (int endpoint = 0; endpoint < ENDPOINTS; endpoint++) begin
          if (recv_valid[node][endpoint] && recv_ready[node][endpoint]) begin
            space_msg_t msg;
            int         src;
            int         match;
            msg = recv_msg[node][endpoint];
            src = int'(msg.origin);
            if (int'(msg.dest) != node) begin
              fail($sformatf("node %0d received a message for node %0d", node, msg.dest));
            end
            if (endpoint_of(msg.kind) != endpoint) begin
              fail($sformatf("node %0d endpoint %0d received kind %0d", node, endpoint,
                             msg.kind));
            end
            if (src >= NODES) fail($sformatf("node %0d received origin %0d", node, src));
            match = -1;
            for (int source = 0; source < ENDPOINTS; source++) begin
              if (expected[src][source][node][endpoint].size() != 0 &&
                  expected[src][source][node][endpoint][0].msg == msg) begin
                match = source;
              end
            end
            if (match < 0) begin
              fail($sformatf(
                   "node %0d endpoint %0d: message %h from %0d was never sent or not next",
                   node, endpoint, msg, src));
            end
            if (cycle - expected[src][match][node][endpoint][0].offered > max_wait) begin
              max_wait = cycle - expected[src][match][node][endpoint][0].offered;
            end
            void'(expected[src][match][node][endpoint].pop_front());
            received[node][endpoint]++;
            kind_seen[int'(msg.kind)]++;
            total_seen++;
            if (endpoint == hot_output && node == hotspot[hot_source] && window_end == 0) begin
              if (window_start == 0) window_start = cycle;
              window_count[src]++;
            end
          end
          recv_ready[node][endpoint] <= ($urandom_range(99) < ready_percent);
        end
      end

      // every hop follows dimension order and stays on the mesh
      for (int node = 0; node < NODES; node++) begin
        for (int port = 1; port < NUM_PORTS; port++) begin
          if (out_valid[node][port]) begin
            if (neighbour(node, port) < 0) begin
              fail($sformatf("node %0d sent a message off the mesh on port %0d", node, port));
            end
            if (out_ready[node][port]) begin
              if (xy_port(node, int'(out_msg[node][port].dest)) != port) begin
                fail($sformatf("node %0d sent a message for %0d on port %0d", node,
                               out_msg[node][port].dest, port));
              end
              hops++;
            end
          end
        end
      end

      if (cycle >= WATCHDOG) begin
        fail($sformatf("watchdog: %0d of %0d messages delivered", total_seen, total_sent));
      end
    end
  end

endmodule
