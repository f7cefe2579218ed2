  // Flow epochs at the source. The link monitor checks the epoch of every head against the
  // model, so these steps only make the cases happen and check the order of the numbers.
  int unsigned reset_cycle_sends = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.head_go && u_dut.staged_reset) reset_cycle_sends++;
  end

  task automatic expect_epoch(int unsigned dest, int unsigned cls, int unsigned seq,
                              bit epoch);
    head_t head;
    repeat (8) @(negedge clk);
    if (heads.size() == 0) begin
      fail($sformatf("no head sent for flow %0d/%0d", dest, cls));
      return;
    end
    head = heads.pop_front();
    if (head.dest != dest || head.cls != cls || head.seq != seq || head.epoch != epoch) begin
      fail($sformatf("head %0d/%0d seq %0d epoch %0d sent, expected %0d/%0d seq %0d epoch %0d",
                     head.dest, head.cls, head.seq, head.epoch, dest, cls, seq, epoch));
    end
  endtask

  task automatic run_epoch();
    // stamped from rst_n, toggled by a reset of the flow only
    frame(9, 1, 1);
    expect_epoch(9, 1, 0, 1'b0);
    ack(9, 1);
    frame(9, 1, 1);
    expect_epoch(9, 1, 1, 1'b0);
    ack(9, 1);
    flow_reset(9, 1);
    frame(9, 1, 1);
    expect_epoch(9, 1, 0, 1'b1);
    ack(9, 1);
    frame(9, 2, 1);
    expect_epoch(9, 2, 0, 1'b0);
    ack(9, 2);
    frame(3, 1, 1);
    expect_epoch(3, 1, 0, 1'b0);
    ack(3, 1);

    // two resets return the epoch
    flow_reset(9, 1);
    flow_reset(9, 1);
    frame(9, 1, 1);
    expect_epoch(9, 1, 0, 1'b1);
    ack(9, 1);

    // A head sent in the reset cycle keeps the old number and epoch, and one sent later
    // starts the new numbering in the new epoch.
    frame(12, 3, 1);
    expect_epoch(12, 3, 0, 1'b0);
    ack(12, 3);
    for (int delay = -1; delay <= 4; delay++) begin
      bit epoch_before;
      int unsigned seq_before;
      head_t head;
      epoch_before = epoch_model[12][3];
      seq_before = next_seq[12][3];
      frame_and_command(12, 3, delay, 1'b0);
      if (heads.size() == 0) begin
        fail($sformatf("delay %0d: no head sent", delay));
        continue;
      end
      head = heads.pop_front();
      if (head.seq == seq_before && head.epoch != epoch_before)
        fail($sformatf("delay %0d: old number %0d sent in the new epoch", delay, head.seq));
      if (head.seq != seq_before && (head.seq != 0 || head.epoch == epoch_before))
        fail($sformatf("delay %0d: number %0d epoch %0d after %0d in epoch %0d", delay, head.seq,
                       head.epoch, seq_before, epoch_before));
      $display("delay %0d: seq %0d epoch %0d, before the reset seq %0d epoch %0d", delay,
               head.seq, head.epoch, seq_before, epoch_before);
      ack(12, 3);
      frame(12, 3, 1);
      expect_epoch(12, 3, (head.seq == seq_before) ? 0 : 1, !epoch_before);
      ack(12, 3);
    end
    if (reset_cycle_sends == 0) fail("no head was sent in the reset cycle of its flow");
    $display("%0d heads sent in the reset cycle of their flow", reset_cycle_sends);
  endtask
