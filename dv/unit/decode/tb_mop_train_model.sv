// tb_mop_train_model: cycle model of the training stage (decode chapter, "Records",
// "Write queue", "Performance events"). Included in tb_mop_model_pkg.
class tb_mop_train_model;
  // Open record
  bit rec_valid;
  bit [63:4] rec_blk;
  int rec_ftq;
  bit rec_known[POSITIONS];
  m_ptr_t rec_ptr[POSITIONS];
  bit rec_changed;
  bit rec_any;
  // Write queue and event counters
  m_wr_t q[$];
  int ev[NUM_EV];
  // Statistics
  int unsigned writes_pushed;
  int unsigned writes_dropped;
  int unsigned records_unchanged;
  int unsigned events[NUM_EV];

  function void open(m_dec_t d);
    rec_valid = 1;
    rec_blk = d.blk;
    rec_ftq = d.ftq;
    rec_changed = 0;
    rec_any = 0;
    for (int p = 0; p < POSITIONS; p++) begin
      rec_known[p] = 0;
      rec_ptr[p] = '0;
    end
  endfunction

  function m_wr_t close();
    m_wr_t r;
    r.blk = rec_blk;
    r.any_valid = rec_any;
    for (int p = 0; p < POSITIONS; p++) r.ptr[p] = rec_known[p] ? rec_ptr[p] : '0;
    return r;
  endfunction

  // One cycle: in are the detector's decisions shown in this cycle. Returns the write
  // presented to the MPT and the event pulses of this cycle.
  function void step(m_dec_t in[$], bit brk, bit clear, output bit wr_valid, output m_wr_t wr,
                     output bit pulse[NUM_EV]);
    m_wr_t closed[$];
    int add[NUM_EV];
    wr_valid = (q.size() != 0) && !clear;
    wr.blk = '0;
    wr.any_valid = 0;
    foreach (wr.ptr[p]) wr.ptr[p] = '0;
    if (q.size() != 0) wr = q[0];
    for (int e = 0; e < NUM_EV; e++) begin
      pulse[e] = (ev[e] != 0);
      add[e] = 0;
    end
    if (brk) begin
      rec_valid = 0;
    end else begin
      foreach (in[i]) begin
        if (!rec_valid || rec_blk != in[i].blk || rec_ftq != in[i].ftq) begin
          if (rec_valid && rec_changed) closed.push_back(close());
          else if (rec_valid) records_unchanged++;
          open(in[i]);
        end
        rec_known[in[i].pos] = 1;
        rec_ptr[in[i].pos] = in[i].new_ptr;
        rec_changed |= !ptr_eq(in[i].new_ptr, in[i].old_ptr);
        rec_any |= in[i].new_ptr.valid;
        if (in[i].refuse != R_NONE) add[in[i].refuse-1]++;
        if (in[i].old_ptr.valid && !ptr_eq(in[i].new_ptr, in[i].old_ptr)) add[EV_STALE]++;
      end
    end
    for (int e = 0; e < NUM_EV; e++) begin
      events[e] += add[e];
      ev[e] = ev[e] - int'(ev[e] != 0) + add[e];
      if (ev[e] > EV_MAX) ev[e] = EV_MAX;
    end
    if (wr_valid) void'(q.pop_front());
    foreach (closed[i]) begin
      if (q.size() < WQ_DEPTH) begin
        q.push_back(closed[i]);
        writes_pushed++;
      end else begin
        writes_dropped++;
      end
    end
    if (clear) q.delete();
  endfunction
endclass
