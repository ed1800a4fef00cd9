// GROUP AND RE SOURCES
// The including bench declares clk, rst_n, both handshakes and uniform(). The
// gap draws fall between the bench's other draws from its generator, so moving
// or reordering them would change the stimulus of every seed.
grp_rec_t group_queue           [$];
re_rec_t  re_queue              [$];
int       input_gap_percent = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    grp_valid <= 1'b0;
    re_valid  <= 1'b0;
  end else begin
    if (!grp_valid || grp_ready) begin
      if (group_queue.size() > 0 && uniform(0, 99) >= input_gap_percent) begin
        grp_valid <= 1'b1;
        grp       <= group_queue.pop_front();
      end else begin
        grp_valid <= 1'b0;
      end
    end
    if (!re_valid || re_ready) begin
      if (re_queue.size() > 0 && uniform(0, 99) >= input_gap_percent) begin
        re_valid <= 1'b1;
        re       <= re_queue.pop_front();
      end else begin
        re_valid <= 1'b0;
      end
    end
  end
end
