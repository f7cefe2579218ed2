  // steady rate of a lone source, flits per cycle from its first flit to its last
  task automatic check_rate();
    real rate;
    rate = real'(flits_out) / real'(last_flit - first_flit + 1);
    $display("%s: %0d flits in %0d cycles, %f per cycle", test_name, flits_out,
             last_flit - first_flit + 1, rate);
    if (rate < 0.97) fail($sformatf("%f flits per cycle kept", rate));
  endtask

  task automatic send_packet(int unsigned dest, int unsigned cls, int unsigned len);
    packet_t pkt;
    pkt.dest = dest;
    pkt.cls = cls;
    pkt.len = len;
    pkt.gap = 0;
    to_send.push_back(pkt);
  endtask

  task automatic wait_packets(int unsigned count);
    for (int wait_cycles = 0; packets_out < count; wait_cycles++) begin
      if (wait_cycles == 5000) fail($sformatf("%0d of %0d packets sent", packets_out, count));
      @(posedge clk);
    end
  endtask

  task automatic expect_protocol(logic [DETAIL_W-1:0] detail);
    repeat (10) @(posedge clk);
    if (protocol_detail.size() == 0) fail($sformatf("no protocol report for %h", detail));
    if (protocol_detail[0] != detail) begin
      fail($sformatf("protocol detail %h where %h is due", protocol_detail[0], detail));
    end
    void'(protocol_detail.pop_front());
  endtask

  localparam int unsigned DEST = 9;
  localparam int unsigned OTHER = 11;

  // a grant held back by the test, given with the pool model kept
  task automatic give_grant(int unsigned dest);
    timed_msg_t grant;
    int found;
    found = -1;
    foreach (grants[index]) if (found < 0 && grants[index].msg.origin == NODE_W'(dest)) found = index;
    if (found < 0) fail($sformatf("no request of %0d to grant", dest));
    grant = grants[found];
    grants.delete(found);
    pool_free[dest] -= grant.msg.pages;
    lease_model[dest] += grant.msg.pages;
    asking[dest] = 1'b0;
    last_grant[dest] = cycle;
    grant.due = 0;
    extra.push_back(grant);
  endtask

  task automatic give_ack(int unsigned dest, int unsigned cls, int unsigned pages,
                          bit wanted = 1'b0);
    timed_msg_t ack;
    ack.msg = make_msg(SPACE_ACK, dest, cls, pages, wanted);
    ack.due = 0;
    used_model[dest] -= pages;
    extra.push_back(ack);
  endtask

  longint recall_cycle;

  task automatic give_recall(int unsigned dest);
    timed_msg_t recall;
    recall.msg = make_msg(SPACE_RECALL, dest, 0, 0, 1'b0);
    recall.due = 0;
    recall_cycle = cycle;
    extra.push_back(recall);
  endtask

  task automatic wait_requests(int unsigned count);
    for (int wait_cycles = 0; requests_seen < count; wait_cycles++) begin
      if (wait_cycles == 5000) fail($sformatf("%0d of %0d requests sent", requests_seen, count));
      @(posedge clk);
    end
  endtask

  task automatic wait_lease(int unsigned dest, int unsigned pages);
    for (int wait_cycles = 0; lease_at(dest) != pages; wait_cycles++) begin
      if (wait_cycles == 5000) fail($sformatf("lease %0d at %0d, %0d awaited", lease_at(dest), dest,
                                             pages));
      @(posedge clk);
    end
  endtask

  // index of the first message sent to dest from the given one on, -1 if none
  function automatic int next_out(int unsigned dest, int from);
    for (int index = from; index < out_seen.size(); index++) begin
      if (out_seen[index].dest == NODE_W'(dest)) return index;
    end
    return -1;
  endfunction

  // the head of a chosen decision cycle is presented two cycles ahead of it
  task automatic send_at(int unsigned dest, int unsigned cls, int unsigned len, longint decide);
    if (cycle > decide - 2) fail($sformatf("cycle %0d already passed", decide));
    wait (cycle == decide - 2);
    @(negedge clk);
    send_packet(dest, cls, len);
  endtask

  // requests as decided, with the cycle and whether the head was sent in that decision, and
  // decisions that sent a head beside a return of the message of their cycle
  longint      ask_cycle[$];
  bit          ask_with_send[$];
  int unsigned head_meets_return;

  always @(posedge clk) begin
    if (rst_n && u_dut.ask_go) begin
      ask_cycle.push_back(cycle);
      ask_with_send.push_back(u_dut.head_go);
    end
    if (rst_n && u_dut.head_go && u_dut.msg_at_head && u_dut.msg_takes_back) head_meets_return++;
  end

  task automatic run_scripted();
    out_hold_percent = 0;
    gap_percent = 0;
    case (test_name)

      // A head of 25 pages against a share of 12 asks for 13 and goes when they arrive. The
      // decision that sends it leaves no free space, so it asks for 25 ahead.
      "grant_wait": begin
        longint granted;
        grant_delay = 50;
        ack_min = 40;
        ack_max = 40;
        send_packet(DEST, 1, 100);
        wait_packets(1);
        granted = last_grant[DEST];
        wait_requests(2);
        if (need_seen[0] != 25 - SHARE || need_seen[1] != 25) begin
          fail($sformatf("needs %0d and %0d, expected %0d and 25", need_seen[0], need_seen[1],
                         25 - SHARE));
        end
        if (granted < 0 || head_cycle[0] > granted + 4) begin
          fail($sformatf("head sent at %0d, grant at %0d", head_cycle[0], granted));
        end
        if (head_cycle[0] < need_cycle[0] + grant_delay) fail("head sent before its grant");
        if (ask_cycle.size() != 2 || !ask_with_send[1] || ask_cycle[1] != head_cycle[0] - 1) begin
          fail("second request not made in the decision that sent the head");
        end
        settle();
        if (counts[CNT_ADMIT_WAITS] != 1) fail($sformatf("%0d waits", counts[CNT_ADMIT_WAITS]));
      end

      // The third head leaves no free space and asks ahead for the share. The share frees
      // before the grant, so the fourth head goes on the share.
      "share_before_grant": begin
        grant_delay = 1000;
        ack_min = 100;
        ack_max = 100;
        repeat (3) send_packet(DEST, 0, 16);
        send_packet(DEST, 0, 20);
        wait_packets(4);
        if (requests_seen != 1 || last_need[DEST] != SHARE) begin
          fail($sformatf("%0d requests, need %0d", requests_seen, last_need[DEST]));
        end
        if (last_grant[DEST] >= 0) fail("head waited for its grant");
        wait (last_grant[DEST] >= 0);
        repeat (4) @(posedge clk);
        if (lease_at(DEST) != SHARE) begin
          fail($sformatf("late grant left a lease of %0d", lease_at(DEST)));
        end
        settle();
      end

      // A source keeps its free lease while it asks, through acknowledgements without wanted,
      // and returns it on the first acknowledgement that carries wanted.
      "keep_while_asking": begin
        grant_delay = 20;
        auto_ack = 1'b0;
        send_packet(DEST, 0, 100);
        wait_packets(1);
        auto_grant = 1'b0;
        wait_requests(2);
        send_packet(DEST, 1, 1);
        repeat (20) @(posedge clk);
        if (packets_out != 1) fail("head sent with no free space");
        give_ack(DEST, 0, 25);
        wait_packets(2);
        repeat (60) @(posedge clk);
        if (returns_seen != 0 || lease_at(DEST) != 25 - SHARE) begin
          fail($sformatf("%0d returns, lease %0d after an acknowledgement without wanted",
                         returns_seen, lease_at(DEST)));
        end
        give_ack(DEST, 1, 2, 1'b1);
        repeat (10) @(posedge clk);
        if (returns_seen != 1 || last_return_pages[DEST] != 25 - SHARE || lease_at(DEST) != 0) begin
          fail($sformatf("%0d returns, last of %0d, lease %0d after a wanted acknowledgement",
                         returns_seen, last_return_pages[DEST], lease_at(DEST)));
        end
        give_grant(DEST);
        auto_grant = 1'b1;
        settle();
      end

      // a free lease stays through a long idle time and comes back whole on a recall
      "no_idle_return": begin
        grant_delay = 20;
        ack_min = 30;
        ack_max = 30;
        send_packet(DEST, 2, 100);
        wait_packets(1);
        settle();
        repeat (5000) begin
          @(posedge clk);
          if (returns_seen != 0) fail($sformatf("lease returned at %0d while idle", cycle));
        end
        if (lease_at(DEST) != 38) fail($sformatf("lease %0d after the idle time", lease_at(DEST)));
        give_recall(DEST);
        repeat (10) @(posedge clk);
        if (last_return_pages[DEST] != 38 || lease_at(DEST) != 0) begin
          fail($sformatf("recall returned %0d and left %0d", last_return_pages[DEST],
                         lease_at(DEST)));
        end
      end

      // an acknowledgement that carries wanted takes the free lease back at once
      "wanted_return": begin
        grant_delay = 20;
        ack_min = 30;
        ack_max = 30;
        wanted_percent = 100;
        send_packet(DEST, 2, 100);
        wait_packets(1);
        wait (last_ack[DEST] >= 0);
        repeat (8) @(posedge clk);
        if (last_return[DEST] < last_ack[DEST] || last_return[DEST] > last_ack[DEST] + 6
            || last_return_pages[DEST] != 38) begin
          fail($sformatf("return of %0d at %0d after the wanted acknowledgement at %0d",
                         last_return_pages[DEST], last_return[DEST], last_ack[DEST]));
        end
      end

      // the flow part of the first is unexpected and the space part of the second
      "unexpected_ack": begin
        timed_msg_t wrong;
        ack_min = 60;
        ack_max = 60;
        send_packet(DEST, 0, 8);
        wait_packets(1);
        repeat (10) @(posedge clk);
        wrong.msg = make_msg(SPACE_ACK, DEST, 1, 2, 1'b0);
        wrong.due = 0;
        extra.push_back(wrong);
        expect_protocol({8'(DEST), 4'd1, 1'b1, 1'b0, 2'(SPACE_ACK)});
        if (used_at(DEST) != 0 || !drained[DEST]) fail("space part of the acknowledgement lost");
        settle();
        expect_protocol({8'(DEST), 4'd0, 1'b0, 1'b1, 2'(SPACE_ACK)});
        if (used_at(DEST) != 0) fail("unexpected pages taken from used");
      end

      // a grant with nothing asked changes no lease
      "unexpected_grant": begin
        timed_msg_t wrong;
        wrong.msg = make_msg(SPACE_GRANT, DEST, 3, 5, 1'b0);
        wrong.due = 0;
        extra.push_back(wrong);
        expect_protocol({8'(DEST), 4'd3, 1'b0, 1'b1, 2'(SPACE_GRANT)});
        if (lease_at(DEST) != 0) fail("unexpected grant raised the lease");
        ack_min = 10;
        ack_max = 10;
        send_packet(DEST, 0, 8);
        settle();
      end

      // a request at a second destination does not wait for the grant of the first
      "two_requests": begin
        grant_delay = 600;
        ack_min = 100;
        ack_max = 100;
        repeat (3) send_packet(DEST, 0, 16);
        send_packet(DEST, 0, 20);
        wait_packets(4);
        if (last_grant[DEST] >= 0 || !asking[DEST]) fail("head to the first destination waited for its grant");
        send_packet(OTHER, 1, 100);
        wait_requests(2);
        if (last_request[OTHER] < 0 || last_grant[DEST] >= 0) begin
          fail($sformatf("request at %0d at %0d, grant at %0d at %0d", OTHER, last_request[OTHER],
                         DEST, last_grant[DEST]));
        end
        if (last_need[OTHER] != 25 - SHARE) fail($sformatf("need %0d at %0d", last_need[OTHER], OTHER));
        settle();
      end

      // a recall takes back the lease at one destination while the source waits at another
      "recall_while_waiting": begin
        grant_delay = 20;
        ack_min = 30;
        ack_max = 30;
        send_packet(DEST, 0, 100);
        wait_packets(1);
        wait_lease(DEST, 38);
        repeat (40) @(posedge clk);
        auto_grant = 1'b0;
        send_packet(OTHER, 0, 100);
        wait_requests(3);
        give_recall(DEST);
        wait (last_return[DEST] >= 0 || cycle > recall_cycle + 20);
        if (last_return[DEST] > recall_cycle + 6 || last_return_pages[DEST] != 38) begin
          fail($sformatf("lease of %0d returned at %0d with %0d pages, recalled at %0d with 38",
                         DEST, last_return[DEST], last_return_pages[DEST], recall_cycle));
        end
        if (packets_out != 1 || !asking[OTHER]) fail("head to the second destination did not wait");
        give_grant(OTHER);
        auto_grant = 1'b1;
        wait_packets(2);
        settle();
      end

      // A request returns the free lease first, then asks for the shortfall or the space held,
      // whichever is more, both counted after the send and the return.
      "need_after_return": begin
        int first;
        int second;
        grant_delay = 20;
        auto_ack = 1'b0;
        send_packet(DEST, 0, 100);
        wait_packets(1);
        wait_lease(DEST, 38);
        give_ack(DEST, 0, 25);
        send_packet(DEST, 0, 8);
        wait_packets(2);
        repeat (6) @(posedge clk);
        first = out_seen.size();
        send_packet(DEST, 0, 120);
        wait_requests(3);
        first = next_out(DEST, first);
        second = (first < 0) ? -1 : next_out(DEST, first + 1);
        if (second < 0) fail("no return and request after the send");
        if (out_seen[first].kind != SPACE_RETURN || out_seen[first].pages != 18
            || out_seen[second].kind != SPACE_REQUEST || out_seen[second].pages != 32) begin
          fail($sformatf("messages %0d pages %0d and %0d pages %0d, expected a return of 18 %s",
                         out_seen[first].kind, out_seen[first].pages, out_seen[second].kind,
                         out_seen[second].pages, "and a request of 32"));
        end
        wait_lease(DEST, 52);
        give_ack(DEST, 0, 2);
        give_ack(DEST, 0, 30);
        settle();
      end

      // a recall returns the free lease, with no request outstanding and with one
      "recall_return": begin
        grant_delay = 20;
        auto_ack = 1'b0;
        send_packet(DEST, 0, 100);
        wait_packets(1);
        wait_lease(DEST, 38);
        give_recall(DEST);
        repeat (10) @(posedge clk);
        if (returns_seen != 1 || last_return_pages[DEST] != 25 || lease_at(DEST) != 13) begin
          fail($sformatf("%0d returns, last of %0d, lease %0d after the first recall", returns_seen,
                         last_return_pages[DEST], lease_at(DEST)));
        end
        auto_grant = 1'b0;
        send_packet(DEST, 1, 1);
        wait_requests(3);
        if (last_need[DEST] != 25) fail($sformatf("need %0d", last_need[DEST]));
        give_ack(DEST, 0, 25);
        wait_packets(2);
        give_recall(DEST);
        repeat (10) @(posedge clk);
        if (!asking[DEST] || returns_seen != 2 || last_return_pages[DEST] != 13
            || lease_at(DEST) != 0) begin
          fail($sformatf("%0d returns, last of %0d, lease %0d after the recall while asking",
                         returns_seen, last_return_pages[DEST], lease_at(DEST)));
        end
        give_grant(DEST);
        auto_grant = 1'b1;
        give_ack(DEST, 1, 2);
        settle();
      end

      // the space held bounds the packets of a flow outstanding, share and whole pool
      "held_limit": begin
        int unsigned most;
        grant_delay = 10;
        ack_min = 3000;
        ack_max = 3000;
        repeat (120) send_packet(DEST, 0, 1);
        most = 0;
        while (packets_out < 120) begin
          @(posedge clk);
          if (acks.size() > most) most = acks.size();
          if (used_at(DEST) > SHARE + POOL) fail($sformatf("%0d pages used", used_at(DEST)));
        end
        if (most != (SHARE + POOL) / 2) begin
          fail($sformatf("%0d packets outstanding at most, expected %0d", most, (SHARE + POOL) / 2));
        end
        settle();
      end

      // the mode is chosen by the flow alone: a head held by the credits of its escape vc waits
      // for them ordered, and the wait is not one for space
      "mode_only": begin
        int unsigned waits;
        ack_min = 2000;
        ack_max = 2000;
        grant_delay = 5;
        held_vc = escape_vc(CLASS_W'(1));
        repeat (VC_DEPTH + 2) send_packet(DEST, 1, 1);
        wait_packets(VC_DEPTH + 1);
        repeat (30) @(posedge clk);
        waits = counts[CNT_ADMIT_WAITS];

        repeat (90) begin
          @(posedge clk);
          if (!(u_dut.head_staged && u_dut.head_fits) || packets_out != VC_DEPTH + 1) begin
            fail("head with room not held by the escape vc");
          end
        end
        if (counts[CNT_ADMIT_WAITS] != waits) fail("a wait for a credit counted as a wait for space");
        held_vc = -1;
        wait_packets(VC_DEPTH + 2);
        foreach (heads[index]) begin
          if (heads[index].mode != ((index == 0) ? MODE_OPEN : MODE_ORDERED)) begin
            fail($sformatf("head %0d sent %s", index, heads[index].mode.name()));
          end
        end
        settle();
      end

      // A follower presented right behind its leader goes ordered on the cycle after the
      // leader's tail, with no request and no wait.
      "follower": begin
        int unsigned sent;
        ack_min = 10;
        ack_max = 10;
        for (int leader_len = 1; leader_len <= 4; leader_len++) begin
          sent = packets_out;
          send_packet(DEST, 1, leader_len);
          send_packet(DEST, 1, 5 - leader_len);
          wait_packets(sent + 2);
          if (heads[sent].mode != MODE_OPEN || heads[sent + 1].mode != MODE_ORDERED) begin
            fail($sformatf("pair behind a %0d-flit leader sent %s and %s", leader_len,
                           heads[sent].mode.name(), heads[sent + 1].mode.name()));
          end
          if (heads[sent + 1].cycle != heads[sent].cycle + leader_len) begin
            fail($sformatf("follower sent %0d cycles after its %0d-flit leader",
                           heads[sent + 1].cycle - heads[sent].cycle, leader_len));
          end
          repeat (60) @(posedge clk);
        end
        if (requests_seen != 0 || counts[CNT_ADMIT_WAITS] != 0) begin
          fail($sformatf("%0d requests and %0d waits", requests_seen, counts[CNT_ADMIT_WAITS]));
        end
        settle();
      end

      // A head that fits is sent in its decision while a wanted acknowledgement of its
      // destination acts in the same cycle, and the return leaves the pages of the head.
      "give_with_head": begin
        longint decide;
        timed_msg_t ack;
        grant_delay = 20;
        auto_ack = 1'b0;
        send_packet(DEST, 0, 100);
        wait_packets(1);
        wait_lease(DEST, 38);
        give_ack(DEST, 0, 25);
        repeat (20) send_packet(DEST, 0, 1);
        wait_packets(21);
        repeat (10) @(posedge clk);
        decide = cycle + 10;
        ack.msg = make_msg(SPACE_ACK, DEST, 0, 2, 1'b1);
        ack.due = decide - 2;
        used_model[DEST] -= 2;
        extra.push_back(ack);
        send_at(DEST, 1, 16, decide);
        wait_packets(22);
        repeat (10) @(posedge clk);
        if (head_meets_return != 1 || head_cycle[21] != decide + 1) begin
          fail($sformatf("head meant for %0d sent at %0d, %0d returns met a send", decide,
                         head_cycle[21] - 1, head_meets_return));
        end
        if (last_return_pages[DEST] != 8 || lease_at(DEST) != 30 || requests_seen != 2) begin
          fail($sformatf("return of %0d, lease %0d, %0d requests", last_return_pages[DEST],
                         lease_at(DEST), requests_seen));
        end
        repeat (19) give_ack(DEST, 0, 2);
        give_ack(DEST, 1, 4);
        settle();
      end

      // a request is made at the first decision of its head while acknowledgements of its
      // destination arrive every cycle
      "ack_meets_ask": begin
        longint staged;
        grant_delay = 20;
        auto_ack = 1'b0;
        repeat (6) send_packet(DEST, 0, 1);
        wait_packets(6);
        wait_lease(DEST, SHARE);
        repeat (6) give_ack(DEST, 0, 2);
        send_packet(DEST, 1, 100);
        staged = -1;
        while (requests_seen < 2) begin
          @(posedge clk);
          if (staged < 0 && u_dut.head_staged) staged = cycle;
          if (staged >= 0 && u_dut.asked_q[DEST] && cycle > staged + 1) begin
            fail($sformatf("head staged at %0d asked at %0d", staged, cycle));
          end
          if (u_dut.asked_q[DEST]) break;
        end
        if (extra.size() == 0) fail("acknowledgements ended before the request");
        wait_packets(7);
        give_ack(DEST, 1, 25);
        settle();
      end

      // A sent head that leaves less free space than its cost asks in its own decision, so the
      // next head finds the grant and does not wait.
      "request_ahead": begin
        grant_delay = 12;
        auto_ack = 1'b0;
        repeat (3) send_packet(DEST, 0, 16);
        wait_packets(3);
        repeat (40) @(posedge clk);
        send_packet(DEST, 0, 16);
        wait_packets(4);
        if (requests_seen != 1 || need_seen[0] != SHARE || ask_cycle.size() != 1
            || !ask_with_send[0] || ask_cycle[0] != head_cycle[2] - 1) begin
          fail($sformatf("%0d requests, first need %0d, not made in the decision of the third head",
                         requests_seen, (requests_seen != 0) ? need_seen[0] : 0));
        end
        if (counts[CNT_ADMIT_WAITS] != 0) fail($sformatf("%0d waits", counts[CNT_ADMIT_WAITS]));
        repeat (4) give_ack(DEST, 0, 4);
        settle();
      end

      // No request is made while a grant could not cover the head. It waits for the
      // acknowledgements of the packets before it and is sent when they free its cost.
      "cover_check": begin
        int unsigned messages;
        longint acked;
        grant_delay = 20;
        auto_ack = 1'b0;
        send_packet(DEST, 0, 100);
        wait_packets(1);
        wait_lease(DEST, 38);
        send_packet(DEST, 0, 60);
        wait_packets(2);
        wait_requests(3);
        if (last_need[DEST] != 40) fail($sformatf("need %0d", last_need[DEST]));
        wait_lease(DEST, 68);
        messages = out_seen.size();
        send_packet(DEST, 0, 288);
        repeat (200) @(posedge clk);
        if (out_seen.size() != messages || packets_out != 2 || counts[CNT_ADMIT_WAITS] != 2) begin
          fail($sformatf("%0d messages and %0d heads with no grant that could cover the head",
                         out_seen.size() - messages, packets_out - 2));
        end
        give_ack(DEST, 0, 25);
        repeat (100) @(posedge clk);
        if (out_seen.size() != messages || packets_out != 2) begin
          fail("head sent or asked one page short of a cover");
        end
        acked = cycle;
        give_ack(DEST, 0, 15);
        wait_packets(3);
        if (head_cycle[2] > acked + 6) fail($sformatf("head sent %0d cycles after its cover",
                                                     head_cycle[2] - acked));
        repeat (20) @(posedge clk);
        if (out_seen.size() != messages) fail("request made after the head that no grant covers");
        give_ack(DEST, 0, 72);
        settle();
      end

      // A grant that covers a waiting head is followed at once by a recall, or by a wanted
      // acknowledgement while the head waits for a credit of its vc. The head is sent and the
      // return leaves its pages.
      "grant_then_recall": begin
        longint granted;
        grant_delay = 20;
        auto_ack = 1'b0;
        auto_grant = 1'b0;
        send_packet(DEST, 0, 100);
        wait_requests(1);
        repeat (10) @(posedge clk);
        give_grant(DEST);
        granted = cycle;
        give_recall(DEST);
        wait_packets(1);
        repeat (10) @(posedge clk);
        if (returns_seen != 0 || lease_at(DEST) != 25 - SHARE || head_cycle[0] > granted + 6) begin
          fail($sformatf("%0d returns, lease %0d, head sent at %0d after the grant at %0d",
                         returns_seen, lease_at(DEST), head_cycle[0], granted));
        end
        give_grant(DEST);
        give_ack(DEST, 0, 25);

        held_vc = escape_vc(CLASS_W'(2));
        send_packet(OTHER, 2, 1);
        send_packet(OTHER, 2, 16);
        wait_packets(3);
        send_packet(OTHER, 2, 100);
        wait_requests(3);
        if (last_need[OTHER] != 19) fail($sformatf("need %0d at %0d", last_need[OTHER], OTHER));
        repeat (10) @(posedge clk);
        give_grant(OTHER);
        give_ack(OTHER, 2, 2, 1'b1);
        repeat (20) @(posedge clk);
        if (packets_out != 3) fail("head sent with no credit");
        if (returns_seen != 1 || last_return_pages[OTHER] != 2 || lease_at(OTHER) != 17) begin
          fail($sformatf("%0d returns, last of %0d, lease %0d while the head waits for a credit",
                         returns_seen, last_return_pages[OTHER], lease_at(OTHER)));
        end
        held_vc = -1;
        wait_packets(4);
        auto_grant = 1'b1;
        give_ack(OTHER, 2, 4);
        give_ack(OTHER, 2, 25);
        settle();
      end

      default: fail($sformatf("no script for %s", test_name));
    endcase
    if (protocol_detail.size() != 0) fail($sformatf("stray protocol report %h", protocol_detail[0]));
    num_packets = packets_out;
    check_leases();
    check_idle();
  endtask

  // Unexpected grants and acknowledgements aimed at a staged head of their node, so that many
  // meet its decision or the decision after. The pages of each are beyond any state of the
  // unit and its flow part names a class that carries no traffic.
  int unsigned meets_grant;
  int unsigned meets_ack;

  always @(posedge clk) begin
    if (rst_n && test_name == "unexpected_window" && u_dut.msg_valid
        && int'(u_dut.msg_origin) == int'(u_dut.space_dest_q) && (u_dut.head_go || u_dut.ask_go)
        && u_dut.msg_pages == 8'hFF) begin
      if (u_dut.msg_kind == SPACE_GRANT) meets_grant++;
      else meets_ack++;
    end
  end

  task automatic aim_unexpected();
    while (to_send.size() != 0) begin
      @(posedge clk);
      if (u_dut.head_staged && extra.size() == 0 && $urandom_range(99) < 50) begin
        timed_msg_t wrong;
        space_kind_e kind;
        kind = ($urandom_range(1) == 0) ? SPACE_GRANT : SPACE_ACK;
        wrong.msg = make_msg(kind, u_dut.space_dest_q, 2 + $urandom_range(1), 255, 1'b0);
        wrong.due = 0;
        extra.push_back(wrong);
        protocol_expected++;
      end
    end
    if (meets_grant < 20 || meets_ack < 20) begin
      fail($sformatf("unexpected grants %0d and acknowledgements %0d met a decision", meets_grant,
                     meets_ack));
    end
    $display("unexpected grants %0d and acknowledgements %0d met a decision", meets_grant, meets_ack);
  endtask
