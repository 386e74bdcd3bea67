// Burst scoreboard for the output stream, built from the items sent to the output unit.
package tb_ctrl_out_sb_pkg;

  class burst_c;
    int unsigned ch;
    int unsigned cause;
    bit [1:0]    symbols [$];
    bit          fades   [$];
    bit          misses  [$];

    function new(int unsigned channel);
      ch = channel;
    endfunction

    // Expected words and TUSER, with the dropped flag given by the caller
    function void expect_words(bit dropped, ref bit [31:0] words[$], ref bit [12:0] users[$]);
      int unsigned count;
      int unsigned word_count;
      bit [31:0]   data;
      bit          fade;
      int unsigned quality;
      bit          truncated;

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

  class scoreboard_c;
    burst_c      closed [$];     // in close order
    bit          flag_due [64];
    int unsigned skipped;
    int unsigned skipped_on [64];
    int unsigned delivered;
    int unsigned delivered_on [64];
    int unsigned false_alarms_on [64];
    int unsigned errors;

    function void clear();
      closed.delete();
      skipped   = 0;
      delivered = 0;
      foreach (flag_due[ch]) begin
        flag_due[ch]        = 1'b0;
        skipped_on[ch]      = 0;
        delivered_on[ch]    = 0;
        false_alarms_on[ch] = 0;
      end
    endfunction

    // FALSE_ALARMS counts a burst at its close, whether it is delivered or dropped later.
    function void close(burst_c burst);
      closed.push_back(burst);
      if (burst.cause == 1 || burst.cause == 2) begin
        false_alarms_on[burst.ch]++;
      end
    endfunction

    // Bursts ahead of the delivered one in close order must have been dropped whole.
    function void deliver(bit [31:0] words[$], bit [12:0] users[$]);
      int          found;
      bit          flag;
      bit [31:0]   exp_words[$];
      bit [12:0]   exp_users[$];
      int unsigned ch;

      ch    = words[0][21:16];
      found = -1;
      flag  = flag_due[ch];
      foreach (closed[index]) begin
        if (closed[index].ch == ch) begin
          closed[index].expect_words(flag, exp_words, exp_users);
          if (exp_words == words && exp_users == users) begin
            found = index;
            break;
          end
          flag = 1'b1;
        end
      end
      if (found < 0) begin
        int unsigned waiting = 0;
        foreach (closed[index]) begin
          waiting += (closed[index].ch == ch);
        end
        $error("scoreboard: channel %0d burst of %0d words (status %h) matches none of its %0d closed bursts (flag due %0d)",
               ch, words.size(), words[0], waiting, flag_due[ch]);
        errors++;
        return;
      end
      for (int index = 0; index < found; index++) begin
        drop(closed.pop_front());
      end
      begin
        burst_c burst = closed.pop_front();
        flag_due[ch] = 1'b0;
        delivered++;
        delivered_on[burst.ch]++;
      end
    endfunction

    function void drop(burst_c burst);
      skipped++;
      skipped_on[burst.ch]++;
      flag_due[burst.ch] = 1'b1;
    endfunction

    // A burst of the same channel closed after the dropped one carries the flag.
    function void flush_remaining();
      while (closed.size() != 0) begin
        drop(closed.pop_front());
      end
    endfunction
  endclass

endpackage
