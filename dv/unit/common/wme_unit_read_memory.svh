// Fake rdma read side, included after the testbench's burst_t and bursts queue

// An accepted read request waits for its random latency
function automatic void queue_burst(burst_t burst, int unsigned latency_min,
                                    int unsigned latency_max);
  burst.addr = read_req.addr;
  burst.tag = read_req.tag;
  burst.due = cycle + $urandom_range(latency_min, latency_max);
  burst.beat = 0;
  bursts.push_back(burst);
endfunction

// A burst whose data is due, picked at random, or -1 when none is due
function automatic int pick_due_burst();
  int unsigned eligible = 0;
  int pick = -1;
  for (int i = 0; i < bursts.size(); i++) if (bursts[i].due <= cycle) eligible++;
  if (eligible != 0) begin
    int unsigned choice = $urandom_range(0, eligible - 1);
    for (int i = 0; i < bursts.size(); i++) begin
      if (bursts[i].due <= cycle) begin
        if (choice == 0 && pick < 0) pick = i;
        else if (choice != 0) choice--;
      end
    end
  end
  return pick;
endfunction

// Tag and index of the next beat of a burst, without its data
function automatic read_beat_t beat_of(burst_t burst);
  read_beat_t beat = '0;
  beat.tag = burst.tag;
  beat.beat = 2'(burst.beat);
  beat.error = 1'b0;
  return beat;
endfunction

// The burst leaves after its fourth beat
function automatic void beat_sent(int pick);
  bursts[pick].beat++;
  if (bursts[pick].beat == 4) bursts.delete(pick);
endfunction
