  // A leader of 1 to 4 flits on an adaptive vc and a follower of its flow on the escape vc,
  // landing 1 to 10 cycles after the tail of the leader. The leader must leave at link rate
  // behind its bypassed head, and the follower head two cycles after it lands, as an open head.
  task automatic test_follower_latency();
    int worst = 0;
    ready_percent = 100;
    max_delay = 1;
    for (int unsigned n = 0; n < 160; n++) begin
      tb_packet leader;
      tb_packet follower;
      int unsigned src = (n * 5 + 1) % NODES;
      int latency;
      // the share at the own port holds one packet, so a follower there waits for a grant
      if (src == NODE_ID) src = (src + 1) % NODES;
      leader = make(src, n % NUM_CLASSES, 1 + n % 4);
      leader.force_escape = 0;
      leader.delay = 1;
      follower = make(src, n % NUM_CLASSES, 1 + (n / 4) % 4);
      follower.force_escape = 1;
      follower.delay = 1 + n / 16;
      wait_drained(20);

      latency = int'(follower.first_beat_cycle - follower.head_cycle);
      if (latency > worst) worst = latency;
      if (follower.head_cycle <= leader.tail_cycle) begin
        model.fail($sformatf("%s landed before the tail of its leader", follower.name()));
      end
      if (leader.last_beat_cycle - leader.first_beat_cycle != leader.flits - 1) begin
        model.fail($sformatf("%s left in %0d cycles", leader.name(),
                             leader.last_beat_cycle - leader.first_beat_cycle + 1));
      end
      if (latency != 2) begin
        model.fail($sformatf("%s first beat %0d cycles after its head, %0d behind the tail of %s",
                             follower.name(), latency, follower.head_cycle - leader.tail_cycle,
                             leader.name()));
      end
    end
    $display("follower latency: worst %0d cycle(s) from head on the link to its first beat", worst);
  endtask
