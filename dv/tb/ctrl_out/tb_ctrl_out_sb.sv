// Burst scoreboard for the output stream, built from the items sent to the output unit.
package tb_ctrl_out_sb_pkg;

  class burst_c;
    int unsigned       ch;
    int unsigned       seq;  // send order within the channel
    bit                dropped;
    int unsigned       cause;
    bit          [1:0] symbols                               [$];
    bit                fades                                 [$];
    bit                misses                                [$];

    function new(int unsigned channel);
      ch = channel;
    endfunction

    // Expected words and TUSER, with the dropped flag given by the caller
    function void expect_words(bit dropped, ref bit [31:0] words[$], ref bit [12:0] users[$]);
      int unsigned        count;
      int unsigned        word_count;
      bit          [31:0] data;
      bit                 fade;
      int unsigned        quality;
      bit                 truncated;

      count      = symbols.size();
      word_count = (count + 15) / 16;
      truncated  = (cause == 3);
      words.delete();
      users.delete();
      words.push_back({7'd0, dropped, 2'(cause), 6'(ch), 16'(2 * count)});
      users.push_back({3'd0, 1'b0, truncated, word_count == 0, 1'b1, 6'(ch)});
      for (int unsigned word = 0; word < word_count; word++) begin
        data    = '0;
        fade    = 1'b0;
        quality = 0;
        for (int unsigned slot = 0; slot < 16; slot++) begin
          int unsigned index = word * 16 + slot;
          if (index < count) begin
            data[2*slot+:2] = symbols[index];
            fade |= fades[index];
            quality += misses[index];
          end
        end
        if (quality > 7) begin
          quality = 7;
        end
        words.push_back(data);
        users.push_back({3'(quality), fade, truncated, word == word_count - 1, 1'b0, 6'(ch)});
      end
    endfunction
  endclass

  // Each channel's bursts leave in the order they were sent, unless dropped. A drop reported by
  // the output unit belongs to the channel's burst that it is receiving, which is the one after
  // the last CLOSE it has taken from that channel, so drops are tied to bursts as they happen
  // and a delivered burst must be the oldest one of its channel that is neither delivered nor
  // dropped.
  class scoreboard_c;
    burst_c lanes[64][$];  // sent and not yet delivered or given up, in send order
    int unsigned sent_on[64];
    int unsigned closes_on[64];  // CLOSE items the output unit has taken
    bit flag_due[64];
    int unsigned dropped_seq[64][$];
    int unsigned skipped;
    int unsigned skipped_on[64];
    int unsigned delivered;
    int unsigned delivered_on[64];
    int unsigned false_alarms_on[64];
    int unsigned errors;

    function void clear();
      skipped   = 0;
      delivered = 0;
      for (int ch = 0; ch < 64; ch++) begin
        lanes[ch].delete();
        dropped_seq[ch].delete();
        sent_on[ch]         = 0;
        closes_on[ch]       = 0;
        flag_due[ch]        = 1'b0;
        skipped_on[ch]      = 0;
        delivered_on[ch]    = 0;
        false_alarms_on[ch] = 0;
      end
    endfunction

    // FALSE_ALARMS counts a burst at its close, whether it is delivered or dropped later.
    function void close(burst_c burst);
      burst.seq = sent_on[burst.ch]++;
      lanes[burst.ch].push_back(burst);
      if (burst.cause == 1 || burst.cause == 2) begin
        false_alarms_on[burst.ch]++;
      end
    endfunction

    // Drop and close events as the output unit reports them, drops of a cycle first.
    function void drop_event(int unsigned ch);
      int unsigned seq = closes_on[ch];
      foreach (lanes[ch][index]) begin
        if (lanes[ch][index].seq == seq) begin
          if (lanes[ch][index].dropped) begin
            $error("scoreboard: channel %0d burst %0d dropped twice", ch, seq);
            errors++;
          end
          lanes[ch][index].dropped = 1'b1;
          dropped_seq[ch].push_back(seq);
          return;
        end
      end
      $error("scoreboard: channel %0d drop of burst %0d, which is not waiting", ch, seq);
      errors++;
    endfunction

    function void close_event(int unsigned ch);
      closes_on[ch]++;
    endfunction

    function void give_up(burst_c burst);
      skipped++;
      skipped_on[burst.ch]++;
      flag_due[burst.ch] = 1'b1;
    endfunction

    function void deliver(bit [31:0] words[$], bit [12:0] users[$]);
      bit          [31:0] exp_words[$];
      bit          [12:0] exp_users[$];
      int unsigned        ch;
      burst_c             burst;

      ch = words[0][21:16];
      while (lanes[ch].size() != 0 && lanes[ch][0].dropped) begin
        give_up(lanes[ch].pop_front());
      end
      if (lanes[ch].size() == 0) begin
        $error("scoreboard: channel %0d burst of %0d words (status %h) delivered with none waiting",
               ch, words.size(), words[0]);
        errors++;
        return;
      end
      burst = lanes[ch].pop_front();
      burst.expect_words(flag_due[ch], exp_words, exp_users);
      if (exp_words != words || exp_users != users) begin
        $error(
            "scoreboard: channel %0d burst %0d: delivered %0d words (status %h), expected %0d (status %h)",
            ch, burst.seq, words.size(), words[0], exp_words.size(), exp_words[0]);
        errors++;
      end
      flag_due[ch] = 1'b0;
      delivered++;
      delivered_on[ch]++;
    endfunction

    // Once the output has drained, every burst still waiting must have been dropped.
    function void flush_remaining();
      for (int ch = 0; ch < 64; ch++) begin
        while (lanes[ch].size() != 0) begin
          if (!lanes[ch][0].dropped) begin
            $error("scoreboard: channel %0d burst %0d was neither delivered nor dropped", ch,
                   lanes[ch][0].seq);
            errors++;
          end
          give_up(lanes[ch].pop_front());
        end
      end
    endfunction
  endclass

endpackage
