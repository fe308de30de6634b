// LINE REFERENCE MODEL
// A line is a set of candidate values, each tagged with the writes in flight
// already applied to it. A write in flight may take effect at any moment
// before its completion, so a read may see any candidate of the closure. An
// observed value prunes the set, and a completed write removes the candidates
// that lack it.

typedef struct {
  line_data_t   data;
  line_poison_t poison;
  logic [7:0]   applied;
} hn_cand_t;

typedef struct {
  bit           valid;
  line_data_t   data;
  line_be_t     be;
  line_poison_t poison;
  string        who;
} hn_pending_write_t;

localparam int unsigned HnPendingWrites = 8;
localparam int unsigned HnHistoryDepth = 512;

// values a line held while one ReadOnce was in flight
class hn_watch;
  line_data_t   values [$];
  line_poison_t poisons[$];
endclass

class hn_line_record;
  line_addr_t        line;
  hn_cand_t          cands         [              $];
  hn_pending_write_t writes        [HnPendingWrites];
  line_data_t        history       [              $];
  line_poison_t      history_poison[              $];
  cache_state_e      state         [             ];
  line_data_t        copy          [             ];
  line_poison_t      copy_poison   [             ];
  hn_watch           watches       [              $];

  function new(line_addr_t line, int requesters);
    hn_cand_t first;
    this.line = line;
    first.data = initial_value(line);
    first.poison = '0;
    first.applied = '0;
    cands.push_back(first);
    history.push_back(first.data);
    history_poison.push_back('0);
    state = new[requesters];
    copy = new[requesters];
    copy_poison = new[requesters];
    foreach (state[r]) state[r] = ST_I;
    foreach (writes[w]) writes[w].valid = 0;
  endfunction
endclass

class hn_ref_model;
  hn_line_record lines[line_addr_t];

  // An injected double-bit data error poisons a granule on the way out only,
  // so a read may carry more poison than the line holds.
  bit poison_may_grow = 0;

  function bit fits(line_data_t cand, line_poison_t cand_poison, line_data_t data,
                    line_poison_t poison);
    if (!poison_may_grow) return same_value(cand, cand_poison, data, poison);
    if ((cand_poison & ~poison) != 0) return 0;
    for (int g = 0; g < 8; g++) if (!poison[g] && cand[64*g+:64] !== data[64*g+:64]) return 0;
    return 1;
  endfunction
  int requesters;
  string names[];

  int unsigned observed = 0;
  int unsigned poisoned_reads = 0;

  function new(int requesters, string names[]);
    this.requesters = requesters;
    this.names = names;
  endfunction

  function hn_line_record get(line_addr_t line);
    if (!lines.exists(line)) lines[line] = new(line, requesters);
    return lines[line];
  endfunction

  static function hn_cand_t normal(hn_cand_t cand);
    for (int g = 0; g < 8; g++) if (cand.poison[g]) cand.data[64*g+:64] = '0;
    return cand;
  endfunction

  static function bit holds(const ref hn_cand_t list[$], input hn_cand_t cand);
    foreach (list[i])
    if (list[i].applied == cand.applied && list[i].poison == cand.poison &&
          list[i].data == cand.data)
      return 1;
    return 0;
  endfunction

  // every value reachable by applying writes in flight in any order
  function void closure(hn_line_record rec, output hn_cand_t out[$]);
    out = {};
    foreach (rec.cands[i])
    if (!holds(out, normal(rec.cands[i]))) out.push_back(normal(rec.cands[i]));
    for (int i = 0; i < out.size(); i++) begin
      for (int w = 0; w < HnPendingWrites; w++) begin
        if (rec.writes[w].valid && !out[i].applied[w]) begin
          hn_cand_t next;
          next = out[i];
          merge_write(next.data, next.poison, rec.writes[w].data, rec.writes[w].be,
                      rec.writes[w].poison);
          next.applied[w] = 1'b1;
          next = normal(next);
          if (!holds(out, next)) out.push_back(next);
        end
      end
    end
  endfunction

  function void remember(hn_line_record rec, line_data_t data, line_poison_t poison);
    foreach (rec.watches[w]) begin
      rec.watches[w].values.push_back(data);
      rec.watches[w].poisons.push_back(poison);
    end
    foreach (rec.history[i])
    if (same_value(rec.history[i], rec.history_poison[i], data, poison)) return;
    rec.history.push_back(data);
    rec.history_poison.push_back(poison);
    if (rec.history.size() > HnHistoryDepth) begin
      void'(rec.history.pop_front());
      void'(rec.history_poison.pop_front());
    end
  endfunction

  function string describe(line_addr_t line);
    hn_line_record rec = get(line);
    string text;
    text =
        $sformatf("line 0x%0h: %0d candidates, writes in flight", addr_of(line), rec.cands.size());
    foreach (rec.writes[w]) if (rec.writes[w].valid) text = {text, " ", rec.writes[w].who};
    text = {text, ", copies"};
    foreach (rec.state[r])
    if (rec.state[r] != ST_I) text = {text, " ", names[r], "=", state_name(rec.state[r])};
    return text;
  endfunction

  // READS
  // A value delivered to a requester must be a legal value of the line now.
  function bit observe(line_addr_t line, line_data_t data, line_poison_t poison, string who);
    hn_line_record rec = get(line);
    hn_cand_t all[$];
    hn_cand_t keep[$];
    closure(rec, all);
    foreach (all[i]) if (fits(all[i].data, all[i].poison, data, poison)) keep.push_back(all[i]);
    observed++;
    if (poison != 0) poisoned_reads++;
    if (keep.size() == 0) begin
      string diff = "";
      foreach (all[i]) begin
        diff = {
          diff, $sformatf(" [candidate %0d poison %02h, granules differing", i, all[i].poison)
        };
        for (int g = 0; g < 8; g++)
        if (all[i].data[64*g+:64] !== data[64*g+:64]) diff = {diff, $sformatf(" %0d", g)};
        diff = {diff, "]"};
      end
      hn_report::fail(
          $sformatf(
          "%s read an illegal value (poison %02h) of %s;%s", who, poison, describe(line), diff));
      return 0;
    end
    hn_report::passed++;
    rec.cands = keep;
    foreach (all[i]) remember(rec, all[i].data, all[i].poison);
    return 1;
  endfunction

  // A ReadOnce keeps no copy and sends no CompAck, so the home may order later
  // writes, and the holder may store again, before its data arrives. Its value
  // may be any the line held since the request was sent, and it never prunes.
  function hn_watch watch_start(line_addr_t line);
    hn_line_record rec = get(line);
    hn_watch watch = new();
    hn_cand_t all[$];
    closure(rec, all);
    foreach (all[i]) begin
      watch.values.push_back(all[i].data);
      watch.poisons.push_back(all[i].poison);
    end
    rec.watches.push_back(watch);
    return watch;
  endfunction

  function bit observe_once(line_addr_t line, line_data_t data, line_poison_t poison,
                            hn_watch watch, string who);
    hn_line_record rec = get(line);
    hn_cand_t all[$];
    bit earlier = 0;
    foreach (rec.watches[w]) if (rec.watches[w] == watch) rec.watches.delete(w);
    closure(rec, all);
    foreach (all[i]) if (fits(all[i].data, all[i].poison, data, poison)) earlier = 1;
    foreach (watch.values[i])
    if (fits(watch.values[i], watch.poisons[i], data, poison)) earlier = 1;
    observed++;
    if (poison != 0) poisoned_reads++;
    hn_report::check(
        earlier, $sformatf(
        "%s read a value (poison %02h) the line never held: %s", who, poison, describe(line)));
    return earlier;
  endfunction

  // STORES BY THE UNIQUE HOLDER
  function void store(line_addr_t line, int requester, line_data_t data, line_poison_t poison);
    hn_line_record rec = get(line);
    hn_cand_t next[$];
    hn_cand_t cand;
    hn_report::check(is_unique(rec.state[requester]), $sformatf(
                     "%s stored to 0x%0h without a unique copy", names[requester], addr_of(line)));
    foreach (rec.cands[i]) begin
      cand = rec.cands[i];
      cand.data = data;
      cand.poison = poison;
      cand = normal(cand);
      if (!holds(next, cand)) next.push_back(cand);
    end
    rec.cands = next;
    rec.copy[requester] = data;
    rec.copy_poison[requester] = poison;
    remember(rec, data, poison);
    check_holders(line, "store");
  endfunction

  // WRITES THROUGH THE HOME
  function int add_write(line_addr_t line, line_data_t data, line_be_t be, line_poison_t poison,
                         string who);
    hn_line_record rec = get(line);
    foreach (rec.writes[w]) begin
      if (!rec.writes[w].valid) begin
        rec.writes[w].valid = 1;
        rec.writes[w].data = data;
        rec.writes[w].be = be;
        rec.writes[w].poison = poison;
        rec.writes[w].who = who;
        return w;
      end
    end
    $fatal(1, "more than %0d writes in flight to one line", HnPendingWrites);
    return -1;
  endfunction

  // once complete, the write is in every later value
  function void complete_write(line_addr_t line, int slot);
    hn_line_record rec = get(line);
    hn_cand_t all[$];
    hn_cand_t keep[$];
    hn_cand_t cand;
    closure(rec, all);
    foreach (all[i]) begin
      remember(rec, all[i].data, all[i].poison);
      if (all[i].applied[slot]) begin
        cand = all[i];
        cand.applied[slot] = 1'b0;
        if (!holds(keep, cand)) keep.push_back(cand);
      end
    end
    rec.cands = keep;
    rec.writes[slot].valid = 0;
    foreach (rec.state[r]) begin
      if (rec.state[r] != ST_I) begin
        bit found = 0;
        foreach (keep[i])
        if (fits(keep[i].data, keep[i].poison, rec.copy[r], rec.copy_poison[r])) found = 1;
        hn_report::check(
            found, $sformatf(
            "%s still holds a copy without the completed write of %s", names[r], describe(line)));
      end
    end
  endfunction

  // a write completed with an error response took no effect
  function void cancel_write(line_addr_t line, int slot);
    hn_line_record rec = get(line);
    hn_cand_t keep[$];
    foreach (rec.cands[i]) if (!rec.cands[i].applied[slot]) keep.push_back(rec.cands[i]);
    rec.cands = keep;
    rec.writes[slot].valid = 0;
  endfunction

  // a read error from memory may now be the line's value
  function void add_poisoned(line_addr_t line);
    hn_line_record rec = get(line);
    hn_cand_t extra[$];
    hn_cand_t cand;
    foreach (rec.cands[i]) begin
      cand = rec.cands[i];
      cand.data = '0;
      cand.poison = '1;
      if (!holds(rec.cands, cand) && !holds(extra, cand)) extra.push_back(cand);
    end
    foreach (extra[i]) rec.cands.push_back(extra[i]);
    remember(rec, '0, '1);
  endfunction

  // REQUESTER COPIES
  function void set_state(line_addr_t line, int requester, cache_state_e state, line_data_t data,
                          line_poison_t poison, string why);
    hn_line_record rec = get(line);
    rec.state[requester] = state;
    rec.copy[requester] = data;
    rec.copy_poison[requester] = poison;
    check_holders(line, why);
  endfunction

  // at most one unique copy, and then no other copy
  function void check_holders(line_addr_t line, string why);
    hn_line_record rec = get(line);
    int holders = 0;
    int unique_holders = 0;
    foreach (rec.state[r]) begin
      if (rec.state[r] != ST_I) holders++;
      if (is_unique(rec.state[r])) unique_holders++;
    end
    hn_report::check(unique_holders == 0 || holders == 1, $sformatf(
                     "unique copy beside another copy after %s: %s", why, describe(line)));
  endfunction

  // MEMORY WRITES
  // Data written to memory must be a value the line has held. The values the
  // line may hold now are matched before the history, because with many
  // writes in flight they can outnumber the places of the history.
  function bit same_written(line_data_t held, line_poison_t held_poison, line_data_t data,
                            line_be_t be, line_poison_t poison);
    for (int g = 0; g < 8; g++) begin
      if (be[8*g+:8] == 0 || poison[g]) continue;
      if (held_poison[g]) return 0;
      for (int b = 8 * g; b < 8 * g + 8; b++) if (be[b] && data[8*b+:8] !== held[8*b+:8]) return 0;
    end
    return 1;
  endfunction

  function bit known_value(line_addr_t line, line_data_t data, line_be_t be, line_poison_t poison);
    hn_line_record rec = get(line);
    hn_cand_t all[$];
    bit held_now = 0;
    closure(rec, all);
    foreach (all[i]) if (same_written(all[i].data, all[i].poison, data, be, poison)) held_now = 1;
    foreach (all[i]) remember(rec, all[i].data, all[i].poison);
    if (held_now) return 1;
    foreach (rec.history[i])
    if (same_written(rec.history[i], rec.history_poison[i], data, be, poison)) return 1;
    return 0;
  endfunction

  // DIRECTED OVERRIDES
  // an extra legal value, such as the half-poisoned line of an isolated forward
  function void add_candidate(line_addr_t line, line_data_t data, line_poison_t poison);
    hn_line_record rec = get(line);
    hn_cand_t cand;
    cand.data = data;
    cand.poison = poison;
    cand.applied = '0;
    cand = normal(cand);
    if (!holds(rec.cands, cand)) rec.cands.push_back(cand);
    remember(rec, cand.data, cand.poison);
  endfunction

  // the line has exactly this value from now on, with no write in flight
  function void set_value(line_addr_t line, line_data_t data, line_poison_t poison);
    hn_line_record rec = get(line);
    hn_cand_t cand;
    cand.data = data;
    cand.poison = poison;
    cand.applied = '0;
    rec.cands = {normal(cand)};
    remember(rec, cand.data, cand.poison);
  endfunction

  // the one value the line can have, when nothing is in flight
  function bit only_value(line_addr_t line, output line_data_t data, output line_poison_t poison);
    hn_line_record rec = get(line);
    hn_cand_t all[$];
    closure(rec, all);
    data   = all[0].data;
    poison = all[0].poison;
    return all.size() == 1;
  endfunction

  // after a fabric reset every line holds what memory holds
  function void restart(hn_mem_model mem);
    foreach (lines[line]) begin
      line_data_t   data;
      line_poison_t poison;
      mem.value_of(line, data, poison);
      if (mem.failed_write.exists(line) || mem.read_error_lines.exists(line)) poison = '1;
      lines[line] = new(line, requesters);
      set_value(line, data, poison);
    end
  endfunction

  function cache_state_e state_of(line_addr_t line, int requester);
    hn_line_record rec = get(line);
    return rec.state[requester];
  endfunction
endclass
