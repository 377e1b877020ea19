// Reference model of the tributary buffer: per-context word queues with ring, pool and cap accounting.
class tbuf_model;

  typedef struct {
    logic [255:0] data;
    logic sof;
    int page;  // pool page serial, or -1 for a ring cell
  } cell_t;

  int contexts;
  int pool_pages;
  int cap_pages;
  int pool_free;
  int released;
  int page_serial;

  cell_t fifo[][$];
  int ring_words[];
  int ring_cap[];
  bit ready[];
  int held[];
  bit recenter[];
  int tail_page[];
  int tail_fill[];
  int ring_head[];  // ring word index of the oldest ring word
  int last_read_ring;  // ring word index of the last read, -1 for a pool word or a miss
  int page_reads[int];
  bit overflow_pending[];
  bit underflow_pending[];
  bit flushed_now[];
  bit overflow_now[];
  int overflows;
  int refusals;
  int underflows;
  int pool_inserts;

  function new(int contexts, int pool_pages, int cap_pages);
    this.contexts = contexts;
    this.pool_pages = pool_pages;
    this.cap_pages = cap_pages;
    fifo = new[contexts];
    ring_words = new[contexts];
    ring_cap = new[contexts];
    ready = new[contexts];
    held = new[contexts];
    recenter = new[contexts];
    tail_page = new[contexts];
    tail_fill = new[contexts];
    ring_head = new[contexts];
    overflow_pending = new[contexts];
    underflow_pending = new[contexts];
    flushed_now = new[contexts];
    overflow_now = new[contexts];
    reset();
  endfunction

  function void reset();
    pool_free = pool_pages;
    released  = 0;
    page_reads.delete();
    for (int c = 0; c < contexts; c++) begin
      fifo[c].delete();
      ring_words[c] = 0;
      ring_cap[c] = 0;
      ready[c] = 0;
      held[c] = 0;
      recenter[c] = 0;
      tail_page[c] = -1;
      tail_fill[c] = 0;
      ring_head[c] = 0;
      overflow_pending[c] = 0;
      underflow_pending[c] = 0;
    end
  endfunction

  function void begin_cycle();
    for (int c = 0; c < contexts; c++) begin
      flushed_now[c]  = 0;
      overflow_now[c] = 0;
    end
  endfunction

  function void end_cycle();
    pool_free += released;
    released = 0;
  endfunction

  function void flush(int c);
    foreach (fifo[c][i]) begin
      if (fifo[c][i].page >= 0) page_reads.delete(fifo[c][i].page);
    end
    fifo[c].delete();
    released += held[c];
    held[c] = 0;
    ring_words[c] = 0;
    tail_page[c] = -1;
    tail_fill[c] = 0;
    ring_head[c] = 0;
    recenter[c] = 0;
    flushed_now[c] = 1;
    if (overflow_now[c]) begin
      overflow_pending[c] = 0;
      overflows--;
    end
  endfunction

  // Returns 1 and the word on a hit, 0 on an underflow
  function bit read(int c, output logic [255:0] data, output logic sof);
    cell_t entry;
    data = '0;
    sof = 0;
    last_read_ring = -1;
    if (c >= contexts || !ready[c] || fifo[c].size() == 0) begin
      if (c < contexts) underflow_pending[c] = 1;
      underflows++;
      return 0;
    end
    entry = fifo[c].pop_front();
    data  = entry.data;
    sof   = entry.sof;
    if (entry.page < 0) begin
      last_read_ring = ring_head[c];
      ring_head[c]   = (ring_head[c] + 1) % ring_cap[c];
      ring_words[c]--;
    end else begin
      page_reads[entry.page]++;
      if (page_reads[entry.page] == 4) begin
        page_reads.delete(entry.page);
        held[c]--;
        released++;
        if (tail_page[c] == entry.page) tail_page[c] = -1;
      end
    end
    return 1;
  endfunction

  // Ring word index that the next write of c takes, -1 for a pool cell or an overflow, -2 when
  // the word is dropped before it reaches the buffer
  function int next_ring_word(int c, logic sof);
    if (c >= contexts || !ready[c]) return -2;
    if (recenter[c]) return sof ? 0 : -2;
    if (tail_page[c] >= 0 && tail_fill[c] < 4) return -1;
    if (ring_words[c] < ring_cap[c]) return (ring_head[c] + ring_words[c]) % ring_cap[c];
    return -1;
  endfunction

  // free_at_start is the pool count before this cycle, writer is 0 or 1. A refused word found its
  // staging queue full and counts as an overflow.
  function void write(int c, logic [255:0] data, logic sof, int writer, int free_at_start,
                      bit refused = 0);
    cell_t entry;
    if (c >= contexts || !ready[c]) return;
    if (recenter[c]) begin
      if (!sof) return;
      flush(c);
      flushed_now[c] = 0;
    end
    entry.data = data;
    entry.sof  = sof;
    if (refused) begin
      recenter[c] = 1;
      overflow_pending[c] = 1;
      overflow_now[c] = 1;
      overflows++;
      refusals++;
      return;
    end
    if (tail_page[c] >= 0 && tail_fill[c] < 4) begin
      entry.page = tail_page[c];
      tail_fill[c]++;
    end else if (ring_words[c] < ring_cap[c]) begin
      entry.page = -1;
      ring_words[c]++;
      tail_page[c] = -1;
    end else if (fifo[c].size() - ring_words[c] < 4 * cap_pages && free_at_start > writer) begin
      page_serial++;
      entry.page = page_serial;
      page_reads[page_serial] = 0;
      tail_page[c] = page_serial;
      tail_fill[c] = 1;
      held[c]++;
      pool_free--;
      pool_inserts++;
    end else begin
      recenter[c] = 1;
      overflow_pending[c] = 1;
      overflow_now[c] = 1;
      overflows++;
      return;
    end
    fifo[c].push_back(entry);
  endfunction

  function int count(int c);
    return fifo[c].size();
  endfunction

endclass
