// Peak list proof rules

  // Match the entries, whose arrays the registers column does not reach, and keep the used flags a
  // prefix of ones over entries sorted by value, then index. The mutated branch differs only between
  // two used entries, so this makes the proof inductive.
  always @(posedge i_clk) begin
    if (checking_r) begin
      for (int entry = 0; entry < 6; entry++) begin
        assert (u_gold.used_r[entry] == u_mutant.used_r[entry]);
        assert (u_gold.value_r[entry] == u_mutant.value_r[entry]);
        assert (u_gold.index_r[entry] == u_mutant.index_r[entry]);
      end
      for (int entry = 1; entry < 6; entry++) begin
        assert (!u_gold.used_r[entry] || (u_gold.used_r[entry-1] &&
            (u_gold.value_r[entry-1] > u_gold.value_r[entry] ||
             (u_gold.value_r[entry-1] == u_gold.value_r[entry] &&
              u_gold.index_r[entry-1] <= u_gold.index_r[entry]))));
      end
    end
  end
