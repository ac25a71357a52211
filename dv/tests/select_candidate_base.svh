// Lookups around the first select cycle of a write

virtual class select_candidate_base extends pick_race_base;
  int offsets = 7;
  int rounds = 3;
  int distance_counts[int];

  // Send a full write with its beat on port 0 and the follower on port 1, and
  // return the admission distance, or a negative value when the write did
  // not take the idle path (AW with its beat, lookup two cycles later)
  task write_and_follow(lmf_env env, longint unsigned line, axi_burst first, int offset,
                        output int write_index, output int follow_index, output int distance);
    longint unsigned start = env.cycle();
    fork
      send_write(env, 0, first, 0);
      begin
        env.wait_cycles(offset);
        send_follower(env, line);
      end
    join
    settle_case(env, $sformatf("%s offset %0d", name, offset));
    write_index = monitor.find_admit(line, 1, 0, start);
    follow_index = find_follower(line, start);
    distance = -100;
    if (write_index < 0 || follow_index < 0) begin
      error($sformatf("%s offset %0d: write or follower not admitted", name, offset));
      return;
    end
    if (monitor.first_w_cycle[0] != monitor.last_aw_cycle[0] ||
        monitor.admits[write_index].cycle != monitor.last_aw_cycle[0] + 3) begin
      return;
    end
    distance = int'(monitor.admits[follow_index].cycle) - int'(monitor.admits[write_index].cycle);
    distance_counts[distance]++;
  endtask

  pure virtual task send_follower(lmf_env env, longint unsigned line);
  pure virtual function int find_follower(longint unsigned line, longint unsigned start);

  function void print_distances();
    string text = "";
    foreach (distance_counts[distance]) begin
      text = {text, $sformatf(" %0d:%0d", distance, distance_counts[distance])};
    end
    $display("%s: follower admitted this many cycles after the write (distance:cases)%s", name,
             text);
    if (!distance_counts.exists(2) || !distance_counts.exists(3)) begin
      error($sformatf("%s: no follower admitted two and three cycles after the write", name));
    end
  endfunction
endclass
