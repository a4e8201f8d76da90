// ============================================================================
// tb_grf_pf_model.svh : transaction-level model of the stride prefetcher
// ============================================================================

localparam int STREAMS = 8;
localparam int DEGREE_MAX = 4;
localparam int DEGREE_RESET = 2;
localparam int WINDOW = 16;
localparam int USED_RAISE = 12;
localparam int USED_KEEP = 8;
localparam int RECOVER = 32;
localparam int LINES_PER_PAGE = 64;

class pf_model;

  // Streams, kept in LRU order: index 0 is the most recently used
  typedef struct {
    longint page;
    int     last;
    int     stride;
    int     conf;
    int     run;
    int     id;
  } stream_t;

  stream_t streams       [$];
  int      next_id;

  // Issue engine
  bit      engine_valid;
  int      engine_id;
  longint  engine_page;
  int      engine_off;
  int      engine_stride;
  int      engine_count;

  // Throttle
  int      degree;
  int      issued;
  int      used;
  int      recover;

  function new();
    reset();
  endfunction

  function void reset();
    streams.delete();
    next_id      = 0;
    engine_valid = 0;
    degree       = DEGREE_RESET;
    issued       = 0;
    used         = 0;
    recover      = 0;
  endfunction

  function void disable_prefetch();
    engine_valid = 0;
  endfunction

  function int find(longint page);
    foreach (streams[k]) if (streams[k].page == page) return k;
    return -1;
  endfunction

  // One training event, as the table takes it
  function void train(logic [37:0] line, bit miss);
    longint page = longint'(line[37:6]);
    int off = int'(line[5:0]);
    int k = find(page);
    stream_t s;
    int want;
    int first;
    bit match;

    if (k < 0) begin
      if (!miss) return;
      // Allocate over the least recently used stream
      if (streams.size() == STREAMS) begin
        if (engine_valid && engine_id == streams[STREAMS-1].id) engine_valid = 0;
        void'(streams.pop_back());
      end
      s.page   = page;
      s.last   = off;
      s.stride = 0;
      s.conf   = 0;
      s.run    = 0;
      s.id     = next_id++;
      streams.push_front(s);
      return;
    end

    s = streams[k];
    streams.delete(k);
    if (off != s.last) begin
      int delta = off - s.last;
      match = delta == s.stride;
      if (match) begin
        s.conf = s.conf == 3 ? 3 : s.conf + 1;
        s.run  = s.run > 0 ? s.run - 1 : 0;
      end else if (s.conf == 0) begin
        s.stride = delta;
        s.conf   = 1;
        s.run    = 0;
      end else begin
        s.conf = s.conf - 1;
        s.run  = 0;
      end
      s.last = off;

      // The degree in force when the event is looked up
      want   = s.conf == 3 ? degree : (s.conf == 2 && degree > 0) ? 1 : 0;
      first  = off + (s.run + 1) * s.stride;

      // Throttle recovery counts saturated predictions while stopped
      if (degree != 0) begin
        recover = 0;
      end else if (!match) begin
        recover = 0;
      end else if (s.conf == 3) begin
        recover++;
        if (recover == RECOVER) begin
          degree  = 1;
          recover = 0;
          issued  = 0;
          used    = 0;
        end
      end

      if (want > s.run && first >= 0 && first < LINES_PER_PAGE) begin
        engine_valid  = 1;
        engine_id     = s.id;
        engine_page   = page;
        engine_off    = first;
        engine_stride = s.stride;
        engine_count  = want - s.run;
      end else if (!match && engine_valid && engine_id == s.id) begin
        engine_valid = 0;
      end
    end
    streams.push_front(s);
  endfunction

  // The engine's next line, once accepted
  function logic [37:0] issue();
    logic [37:0] line = {engine_page[31:0], 6'(engine_off)};
    foreach (streams[k]) if (streams[k].id == engine_id) streams[k].run++;
    engine_off += engine_stride;
    engine_count--;
    if (engine_count == 0 || engine_off < 0 || engine_off >= LINES_PER_PAGE) engine_valid = 0;
    return line;
  endfunction

  // Accuracy window, one cycle of results at a time
  function void results(bit was_issued, bit was_used);
    if (was_used && used < WINDOW) used++;
    if (was_issued) begin
      issued++;
      if (issued == WINDOW) begin
        if (used >= USED_RAISE) begin
          if (degree < DEGREE_MAX) degree++;
        end else if (used < USED_KEEP) begin
          if (degree > 0) degree--;
        end
        issued = 0;
        used   = 0;
      end
    end
  endfunction

endclass
