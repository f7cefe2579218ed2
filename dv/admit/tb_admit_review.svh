  localparam int unsigned FAR = 15;

  // held space at every destination, every cycle
  always @(posedge clk) begin
    if (review && rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        if (used_at(node) > (node == NODE_ID ? OWN_SHARE_PAGES : SHARE) + lease_at(node)) begin
          fail($sformatf("%0d pages used at %0d with a lease of %0d", used_at(node), node,
                         lease_at(node)));
        end
      end
    end
  end

  // acknowledgements of DEST as the unit takes them, and the cycle of each recall taken
  // and each decision of DEST
  longint review_ack_cycle[$];
  longint review_recall_cycle[$];
  longint review_decide_cycle[$];

  always @(posedge clk) begin
    if (review && rst_n) begin
      if (space_in.valid && space_in.msg.kind == SPACE_ACK && space_in.msg.origin == NODE_W'(DEST)) begin
        review_ack_cycle.push_back(cycle);
      end
      if (u_dut.msg_valid && u_dut.msg_kind == SPACE_RECALL) review_recall_cycle.push_back(cycle);
      if ((u_dut.head_go || u_dut.ask_go) && int'(u_dut.space_dest_q) == DEST) begin
        review_decide_cycle.push_back(cycle);
      end
    end
  end

  // messages to DEST from index first on, as kind and pages
  function automatic string review_messages(int first);
    string text = "";
    for (int index = first; index < out_seen.size(); index++) begin
      if (out_seen[index].dest != NODE_W'(DEST)) continue;
      text = {text, $sformatf(" %s %0d at %0d", out_seen[index].kind.name(), out_seen[index].pages,
                              out_seen_cycle[index])};
    end
    return text == "" ? " none" : text;
  endfunction

  task automatic wait_used(int unsigned dest, int unsigned pages);
    for (int wait_cycles = 0; used_at(dest) != pages; wait_cycles++) begin
      if (wait_cycles == 5000) fail($sformatf("%0d pages used at %0d, %0d awaited", used_at(dest),
                                             dest, pages));
      @(posedge clk);
    end
  endtask

  // Lease 13 at DEST with nothing used and nothing asked. A 100-flit head asks for 13 and its
  // send asks ahead for 25. A recall while 25 pages are in use returns 25, and the
  // acknowledgement then frees the packet.
  task automatic recall_edge_start();
    send_packet(DEST, 0, 100);
    wait_packets(packets_out + 1);
    wait_lease(DEST, 38);
    give_recall(DEST);
    wait_lease(DEST, 13);
    give_ack(DEST, 0, 25);
    wait_used(DEST, 0);
    wait (to_send.size() == 0);
    repeat (10) @(posedge clk);
    if (lease_at(DEST) != 13 || used_at(DEST) != 0 || asking[DEST] || u_dut.asked_q[DEST]) begin
      fail($sformatf("start of the case with lease %0d, %0d used, request %0d", lease_at(DEST),
                     used_at(DEST), u_dut.asked_q[DEST]));
    end
  endtask

  // The recall is taken offset cycles after the decision of a 100-flit head.
  task automatic recall_edge_case(int offset);
    int first;
    int sent;
    int ask;
    int other;
    longint decide;
    timed_msg_t recall;

    recall_edge_start();
    first = out_seen.size();
    sent = packets_out;
    review_recall_cycle.delete();
    review_decide_cycle.delete();
    decide = cycle + 10;
    recall.msg = make_msg(SPACE_RECALL, DEST, 0, 0, 1'b0);
    recall.due = decide - 2 + offset;
    extra.push_back(recall);
    send_at(DEST, 1, 100, decide);
    wait_packets(sent + 1);
    wait_lease(DEST, 38);
    repeat (20) @(posedge clk);
    if (review_recall_cycle.size() != 1 || review_decide_cycle.size() == 0
        || review_recall_cycle[0] - review_decide_cycle[0] != offset) begin
      fail($sformatf("recall meant %0d cycles after the decision taken at %0d, first decision at %0d",
                     offset, (review_recall_cycle.size() != 0) ? review_recall_cycle[0] : -1,
                     (review_decide_cycle.size() != 0) ? review_decide_cycle[0] : -1));
    end
    ask = next_out(DEST, first);
    other = (ask < 0) ? -1 : next_out(DEST, ask + 1);
    $display("recall %0d cycles after the decision: messages%s, head sent at %0d, decided at %0d",
             offset, review_messages(first), head_cycle[sent], review_decide_cycle[0]);

    if (offset < 0) begin
      if (other < 0 || out_seen[ask].kind != SPACE_RETURN || out_seen[ask].pages != 13
          || out_seen[other].kind != SPACE_REQUEST || out_seen[other].pages != 13) begin
        fail($sformatf("recall before the decision: messages%s, expected a RETURN of 13 and a REQUEST of 13",
                       review_messages(first)));
      end
      if (head_cycle[sent] < out_seen_cycle[other] + grant_delay) begin
        fail($sformatf("head sent at %0d, before the grant of the request at %0d", head_cycle[sent],
                       out_seen_cycle[other]));
      end
    end else begin
      if (ask < 0 || out_seen[ask].kind != SPACE_REQUEST || out_seen[ask].pages != 25) begin
        fail($sformatf("recall %0d cycles after the decision: messages%s, expected a REQUEST of 25",
                       offset, review_messages(first)));
      end
      for (int index = first; index < out_seen.size(); index++) begin
        if (out_seen[index].dest == NODE_W'(DEST) && out_seen[index].kind == SPACE_RETURN) begin
          fail($sformatf("recall %0d cycles after the decision: messages%s, expected no RETURN",
                         offset, review_messages(first)));
        end
      end
      if (head_cycle[sent] != review_decide_cycle[0] + 1) begin
        fail($sformatf("head decided at %0d sent at %0d", review_decide_cycle[0], head_cycle[sent]));
      end
    end

    // back to nothing held
    give_ack(DEST, 1, 25);
    wait_used(DEST, 0);
    give_recall(DEST);
    wait_lease(DEST, 0);
    repeat (20) @(posedge clk);
  endtask

  task automatic run_review();
    out_hold_percent = 0;
    gap_percent = 0;
    case (test_name)

      "recall_edge": begin
        grant_delay = 20;
        auto_ack = 1'b0;
        recall_edge_case(-1);
        recall_edge_case(0);
        recall_edge_case(1);
        settle();
      end

      // A stream of 1-flit packets against acknowledgements after 60 cycles asks ahead for
      // 12, 24 and 38, which is the whole pool, and asks no more.
      "lease_ceiling": begin
        int unsigned most;
        int unsigned top;
        dest_choice = {DEST};
        class_limit = 1;
        max_len = 1;
        ack_min = 60;
        ack_max = 60;
        grant_delay = 12;
        repeat (3000) to_send.push_back(random_packet());
        most = 0;
        top = 0;
        while (packets_out < 3000) begin
          @(posedge clk);
          if (acks.size() > most) most = acks.size();
          if (lease_at(DEST) > top) top = lease_at(DEST);
          if (lease_at(DEST) > POOL) fail($sformatf("lease %0d above the pool", lease_at(DEST)));
        end
        settle();
        $display("needs %p, lease at most %0d, %0d packets outstanding at most", need_seen, top, most);
        if (need_seen.size() != 3 || need_seen[0] != 12 || need_seen[1] != 24 || need_seen[2] != 38) begin
          fail($sformatf("needs %p, expected 12, 24 and 38", need_seen));
        end
        if (top != POOL) fail($sformatf("lease reached %0d, not %0d", top, POOL));
        if (most > (SHARE + POOL) / 2) fail($sformatf("%0d packets outstanding", most));
        $display("lease_ceiling: %0d flits in %0d cycles", flits_out, last_flit - first_flit + 1);
      end

      // A stream at its whole pool stops with 41 packets out and 4 pages free. The recall
      // takes those 4, and a 288-flit head then waits for the acknowledgements, because its
      // holding of 82 pages covers it.
      "own_cover": begin
        int first;
        int head;
        longint covered;
        grant_delay = 12;
        auto_ack = 1'b0;
        repeat (41) send_packet(DEST, 0, 1);
        wait_packets(41);
        wait_lease(DEST, POOL);
        repeat (20) @(posedge clk);
        if (requests_seen != 3 || used_at(DEST) != 82) begin
          fail($sformatf("%0d requests and %0d pages used after 41 packets", requests_seen,
                         used_at(DEST)));
        end
        first = out_seen.size();
        give_recall(DEST);
        repeat (10) @(posedge clk);
        if (out_seen.size() != first + 1 || out_seen[first].kind != SPACE_RETURN
            || out_seen[first].pages != 4 || lease_at(DEST) != POOL - 4) begin
          fail($sformatf("recall gave messages%s and lease %0d, expected a RETURN of 4",
                         review_messages(first), lease_at(DEST)));
        end

        first = out_seen.size();
        send_packet(DEST, 1, 288);
        repeat (50) @(posedge clk);
        if (packets_out != 41 || out_seen.size() != first) fail("288-flit head sent or asked before any acknowledgement");
        review_ack_cycle.delete();
        repeat (41) give_ack(DEST, 0, 2);
        for (int wait_cycles = 0; packets_out < 42 || review_ack_cycle.size() < 41; wait_cycles++) begin
          if (wait_cycles == 2000) fail("288-flit head never sent");
          @(posedge clk);
        end
        repeat (20) @(posedge clk);
        head = 41;
        covered = review_ack_cycle[35];
        $display("288-flit head sent at %0d, 36th acknowledgement at %0d, 34th at %0d, messages%s",
                 head_cycle[head], covered, review_ack_cycle[33], review_messages(first));
        if (out_seen.size() != first) begin
          fail($sformatf("messages%s after the RETURN of 4, expected none; head sent %0d cycles after the 36th acknowledgement",
                         review_messages(first), head_cycle[head] - covered));
        end
        if (head_cycle[head] > covered + 6) begin
          fail($sformatf("head sent %0d cycles after the 36th acknowledgement", head_cycle[head] - covered));
        end
        give_ack(DEST, 1, 72);
        settle();
      end

      // A recall with nothing held is ignored. Then a head that asked with free 0 keeps what its
      // grant brings against a recall that came before the grant.
      "late_recall": begin
        int first;
        int events_before;
        longint granted;
        grant_delay = 20;
        auto_ack = 1'b0;
        auto_grant = 1'b0;
        first = out_seen.size();
        events_before = events.size();
        give_recall(DEST);
        repeat (30) @(posedge clk);
        if (out_seen.size() != first || events.size() != events_before || protocol_seen != 0) begin
          fail($sformatf("recall with nothing held gave messages%s and %0d reports", review_messages(first),
                         events.size() - events_before));
        end

        // 60 flits asks 12, then 15 ahead after returning 9
        send_packet(DEST, 0, 60);
        wait_requests(1);
        give_grant(DEST);
        wait_packets(1);
        wait_requests(2);
        if (need_seen[0] != 12 || need_seen[1] != 15 || last_return_pages[DEST] != 9) begin
          fail($sformatf("needs %p and a return of %0d, expected 12, 15 and 9", need_seen,
                         last_return_pages[DEST]));
        end
        give_grant(DEST);
        wait_lease(DEST, 18);

        // 100 flits returns 15 and asks 25 with nothing free
        first = out_seen.size();
        send_packet(DEST, 1, 100);
        wait_requests(3);
        repeat (5) @(posedge clk);
        if (last_need[DEST] != 25 || lease_at(DEST) != 3 || used_at(DEST) != 15) begin
          fail($sformatf("messages%s, lease %0d, %0d used, expected a RETURN of 15 and a REQUEST of 25",
                         review_messages(first), lease_at(DEST), used_at(DEST)));
        end

        first = out_seen.size();
        give_recall(DEST);
        repeat (10) @(posedge clk);
        if (out_seen.size() != first || packets_out != 1) begin
          fail($sformatf("recall while asking gave messages%s, %0d heads sent", review_messages(first),
                         packets_out));
        end
        give_grant(DEST);
        granted = cycle;
        wait_packets(2);
        $display("head sent %0d cycles after its grant, lease %0d, %0d used", head_cycle[1] - granted,
                 lease_at(DEST), used_at(DEST));
        if (head_cycle[1] > granted + 6) fail($sformatf("head sent %0d cycles after its grant",
                                                        head_cycle[1] - granted));
        auto_grant = 1'b1;
        give_ack(DEST, 0, 15);
        give_ack(DEST, 1, 25);
        settle();
      end

      "far_flow_rate": begin
        dest_choice = {FAR};
        class_limit = 1;
        max_len = 1;
        ack_min = 35;
        ack_max = 35;
        grant_delay = 22;
        repeat (3000) to_send.push_back(random_packet());
        settle();
        check_rate();
      end

      default: fail($sformatf("no review case %s", test_name));
    endcase
    if (protocol_detail.size() != 0 || protocol_seen != 0) fail("protocol reported");
    num_packets = packets_out;
    check_leases();
    check_idle();
  endtask
