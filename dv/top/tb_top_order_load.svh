// FLOOD
// Chosen ports run at 10 Gb/s with one or two frames of their stream
// always queued, each stamped when it is queued, so the pipeline takes a
// descriptor in every cycle that it has no other op for. Ready then drops
// on those ports, and no latency bound applies to their frames.
int flood_stream[NUM_PORTS];  // -1 for a port left alone
int unsigned flood_len_max;
bit flood_on;

initial begin
  foreach (flood_stream[p]) flood_stream[p] = -1;
  flood_on = 0;
end

task automatic flood_feed();
  desc_t d;
  int    s;
  while (flood_on) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      s = flood_stream[p];
      if (s >= 0 && ports[p].queue.size() < 2) begin
        d = stream_desc(s, stream_kind.exists(s) ? stream_kind[s] : 1);
        d.length = MIN_FRAME + $urandom_range(flood_len_max - MIN_FRAME);
        send(p, d, ptp_now(), 0, 0);
      end
    end
  end
endtask

task automatic flood_start(int unsigned len_max = MIN_FRAME);
  foreach (flood_stream[p]) begin
    if (flood_stream[p] >= 0) begin
      ports[p].fast = 1;
      ports[p].keeps_rate = 0;
    end
  end
  flood_len_max = len_max;
  flood_on = 1;
  fork
    flood_feed();
  join_none
endtask

// Every port of the flood to one stream, from its next queued frame on
function automatic void flood_all(int s);
  foreach (flood_stream[p]) begin
    if (flood_stream[p] >= 0) flood_stream[p] = s;
  end
endfunction

// The queues then drain at the line rate of each port
task automatic flood_stop();
  flood_on = 0;
  drain();
  foreach (flood_stream[p]) begin
    ports[p].fast = p < FAST_PORTS;
    ports[p].keeps_rate = 1;
    flood_stream[p] = -1;
  end
endtask
