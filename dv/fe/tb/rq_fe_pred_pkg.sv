// Reference model of the fetch front end's predictor
package rq_fe_pred_pkg;

  `include "rq_fe_defs.vh"

  // geometry of the specification's defaults
  localparam int PC_W = 40;
  localparam int VPC_W = PC_W - 2;
  localparam int T0_ROWS = 1024;
  localparam int TAGE_ROWS = 256;
  localparam int BTB_SETS = 256;
  localparam int RAS_ENTRIES = 16;
  localparam int N0 = $clog2(T0_ROWS);
  localparam int NT = $clog2(TAGE_ROWS);
  localparam int NS = $clog2(BTB_SETS);

  typedef bit [47:0] chunk_t;
  typedef bit [RQ_FE_HIST_W-1:0] hist_t;
  typedef bit [VPC_W-1:0] vpc_t;
  typedef bit [RQ_FE_TYPE_W-1:0] btype_t;

  // hashes

  function automatic int hist_length(int table_num);
    case (table_num)
      1: return RQ_FE_T1_HIST;
      2: return RQ_FE_T2_HIST;
      3: return RQ_FE_T3_HIST;
      default: return RQ_FE_T4_HIST;
    endcase
  endfunction

  function automatic int tag_width(int table_num);
    case (table_num)
      1: return RQ_FE_T1_TAG_W;
      2: return RQ_FE_T2_TAG_W;
      3: return RQ_FE_T3_TAG_W;
      default: return RQ_FE_T4_TAG_W;
    endcase
  endfunction

  // bit i of the history goes into bit i mod width
  function automatic int fold(hist_t hist, int length, int width);
    int folded = 0;
    for (int i = 0; i < length; i++) folded ^= int'(hist[i]) << (i % width);
    return folded;
  endfunction

  function automatic int low_bits(chunk_t chunk, int lsb, int width);
    return int'((chunk >> lsb) & ((48'd1 << width) - 1));
  endfunction

  function automatic int t0_row(chunk_t chunk);
    return low_bits(chunk, 0, N0) ^ low_bits(chunk, N0, N0);
  endfunction

  function automatic int tage_row(chunk_t chunk, hist_t hist, int table_num);
    return low_bits(chunk, 0, NT) ^ low_bits(chunk, NT, NT) ^ fold(hist, hist_length(table_num), NT);
  endfunction

  function automatic int tage_tag(chunk_t chunk, hist_t hist, int table_num);
    int width = tag_width(table_num);
    int length = hist_length(table_num);
    int tag = low_bits(chunk, RQ_FE_TAG_OFF, width) ^ fold(hist, length, width) ^
        (fold(hist, length, width - 1) << 1);
    return tag & ((1 << width) - 1);
  endfunction

  function automatic int btb_set(chunk_t chunk);
    return low_bits(chunk, 0, NS);
  endfunction

  function automatic int btb_tag(chunk_t chunk);
    return low_bits(chunk, NS, RQ_FE_BTB_TAG_W) ^ low_bits(chunk, NS + 12, RQ_FE_BTB_TAG_W);
  endfunction

  // predecode

  function automatic bit is_link(bit [4:0] reg_num);
    return reg_num == 5'd1 || reg_num == 5'd5;
  endfunction

  function automatic btype_t predecode(bit [31:0] word);
    bit [4:0] rd = word[11:7];
    bit [4:0] rs1 = word[19:15];
    case (word[6:0])
      7'b1100011: return RQ_FE_TYPE_COND;
      7'b1101111: return is_link(rd) ? RQ_FE_TYPE_CALL : RQ_FE_TYPE_JUMP;
      7'b1100111: begin
        if (!is_link(rd)) return is_link(rs1) ? RQ_FE_TYPE_RET : RQ_FE_TYPE_IJUMP;
        if (!is_link(rs1) || rs1 == rd) return RQ_FE_TYPE_ICALL;
        return RQ_FE_TYPE_RETCALL;
      end
      default: return RQ_FE_TYPE_NONE;
    endcase
  endfunction

  function automatic bit [RQ_FE_RAS_OP_W-1:0] stack_action(btype_t btype);
    case (btype)
      RQ_FE_TYPE_CALL, RQ_FE_TYPE_ICALL: return RQ_FE_RAS_PUSH;
      RQ_FE_TYPE_RET: return RQ_FE_RAS_POP;
      RQ_FE_TYPE_RETCALL: return RQ_FE_RAS_POPPUSH;
      default: return RQ_FE_RAS_NONE;
    endcase
  endfunction

  function automatic bit is_return(btype_t btype);
    return btype == RQ_FE_TYPE_RET || btype == RQ_FE_TYPE_RETCALL;
  endfunction

  // BTB training of a block ending at its final end slot: at most one of
  // insert, correct and invalidate
  function automatic bit [RQ_FE_BTB_KIND_W-1:0] btb_training_kind(bit taken, bit hit, bit hit_is_pred_end,
                                                                   btype_t hit_type, btype_t pd_type,
                                                                   bit target_differs);
    if (taken && !hit && pd_type != RQ_FE_TYPE_NONE) return RQ_FE_BTB_INSERT;
    if (hit && hit_is_pred_end) begin
      if (pd_type == RQ_FE_TYPE_NONE) return RQ_FE_BTB_INVALIDATE;
      if (taken && !is_return(hit_type) && target_differs) return RQ_FE_BTB_CORRECT;
    end
    return RQ_FE_BTB_NOP;
  endfunction

  // TAGE

  // per-slot metadata, {final, pA, provider counter, P} from the top bit down
  typedef struct packed {
    bit final_taken;
    bit alt_taken;
    bit [2:0] prov_ctr;
    bit [2:0] prov;
  } tage_meta_t;

  // rows and tags of one block; entries tables are numbered 1 to 4
  typedef struct {
    int row0;
    int row[1:4];
    int tag[1:4];
  } tage_index_t;

  typedef struct {
    bit [3:0] taken;
    tage_meta_t meta[4];
  } tage_pred_t;

  typedef struct {
    bit [3:0] slots;
    bit [3:0] taken;
    tage_meta_t meta[4];
    tage_index_t index;
  } tage_train_t;

  // changed: a row written differs from the row read
  typedef struct {
    bit write;
    bit changed;
    bit alloc;
    bit alloc_fail;
    bit clear;
  } tage_events_t;

  typedef struct {
    bit [10:0] tag;
    bit [2:0] ctr;
  } tage_entry_t;

  function automatic tage_index_t tage_index(chunk_t chunk, hist_t hist);
    tage_index_t index;
    index.row0 = t0_row(chunk);
    for (int i = 1; i <= 4; i++) begin
      index.row[i] = tage_row(chunk, hist, i);
      index.tag[i] = tage_tag(chunk, hist, i);
    end
    return index;
  endfunction

  class rq_fe_tage_model;
    bit [1:0] t0[T0_ROWS][4];
    tage_entry_t entries[1:4][TAGE_ROWS][4];
    bit useful[1:4][TAGE_ROWS][4];
    bit [RQ_FE_USEALT_W-1:0] use_alt;
    bit [RQ_FE_TICK_W-1:0] tick;
    bit [RQ_FE_LFSR_W-1:0] lfsr;

    // event totals
    int unsigned writes, allocs, alloc_fails, clears;

    function new();
      reset();
      for (int r = 0; r < T0_ROWS; r++) walk_row(r);
    endfunction

    // state that rst_n itself resets; the arrays keep their contents
    function void reset();
      use_alt = RQ_FE_USEALT_RESET;
      tick = '0;
      lfsr = RQ_FE_LFSR_SEED;
      foreach (useful[i, r, k]) useful[i][r][k] = 1'b0;
    endfunction

    function void walk_row(int r);
      for (int k = 0; k < 4; k++) begin
        t0[r][k] = '0;
        if (r < TAGE_ROWS) for (int i = 1; i <= 4; i++) entries[i][r][k] = '{tag: '0, ctr: '0};
      end
    endfunction

    function bit tag_match(tage_index_t index, int i, int k);
      return entries[i][index.row[i]][k].tag == 11'(index.tag[i]);
    endfunction

    function tage_pred_t predict(tage_index_t index);
      tage_pred_t pred;
      for (int k = 0; k < 4; k++) begin
        int prov = 0;
        int alt = 0;
        bit [1:0] base_ctr = t0[index.row0][k];
        bit base_taken = base_ctr >= 2;
        tage_meta_t meta;

        // provider and alternate
        for (int i = 4; i >= 1; i--) begin
          if (tag_match(index, i, k)) begin
            if (prov == 0) prov = i;
            else if (alt == 0) alt = i;
          end
        end

        meta.prov = 3'(prov);
        if (prov == 0) begin
          meta.prov_ctr = 3'(base_ctr);
          meta.alt_taken = base_taken;
          meta.final_taken = base_taken;
        end else begin
          bit [2:0] ctr = entries[prov][index.row[prov]][k].ctr;
          bit prov_weak = ctr == 3'd3 || ctr == 3'd4;
          meta.prov_ctr = ctr;
          meta.alt_taken = alt == 0 ? base_taken : entries[alt][index.row[alt]][k].ctr >= 3'd4;
          meta.final_taken = prov_weak && use_alt >= RQ_FE_USEALT_MIN ? meta.alt_taken : ctr >= 3'd4;
        end
        pred.meta[k] = meta;
        pred.taken[k] = meta.final_taken;
      end
      return pred;
    endfunction

    // The tables above the provider whose entry at the block's row has a
    // clear useful bit.
    function bit [4:1] candidates(tage_train_t block, int k);
      bit [4:1] found = '0;
      for (int j = int'(block.meta[k].prov) + 1; j <= 4; j++)
        found[j] = !useful[j][block.index.row[j]][k];
      return found;
    endfunction

    function bit counter_saturated(tage_meta_t meta, bit outcome);
      if (meta.prov == 0) return outcome ? meta.prov_ctr == 3'd3 : meta.prov_ctr == 3'd0;
      return outcome ? meta.prov_ctr == 3'd7 : meta.prov_ctr == 3'd0;
    endfunction

    // whether the block changes an array, from its metadata and the useful bits
    function bit changes_array(tage_train_t block);
      for (int k = 0; k < 4; k++) begin
        if (block.slots[k]) begin
          tage_meta_t meta = block.meta[k];
          bit outcome = block.taken[k];
          if (!counter_saturated(meta, outcome)) return 1'b1;
          if (meta.final_taken != outcome && meta.prov < 4 && candidates(block, k) != '0)
            return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void step_lfsr();
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    endfunction

    // Steps 1 to 4 of every trained slot in slot order, then the useful-bit
    // clear. The rows written are those of the arrays now, as the write
    // cycle takes them from the read just before.
    function tage_events_t train(tage_train_t block, bit write);
      tage_events_t events = '{default: 0};
      bit clear = 1'b0;
      events.write = write;

      for (int k = 0; k < 4; k++) begin
        if (block.slots[k]) begin
          tage_meta_t meta = block.meta[k];
          bit outcome = block.taken[k];
          int prov = meta.prov;
          bit prov_taken = meta.prov_ctr >= 3'd4;
          bit prov_weak = meta.prov_ctr == 3'd3 || meta.prov_ctr == 3'd4;
          bit [4:1] found;

          // counter
          if (write) begin
            if (prov == 0) begin
              bit [1:0] ctr = t0[block.index.row0][k];
              if (outcome && ctr != 2'd3) ctr++;
              if (!outcome && ctr != 2'd0) ctr--;
              if (ctr != t0[block.index.row0][k]) events.changed = 1'b1;
              t0[block.index.row0][k] = ctr;
            end else if (tag_match(block.index, prov, k)) begin
              bit [2:0] ctr = entries[prov][block.index.row[prov]][k].ctr;
              if (outcome && ctr != 3'd7) ctr++;
              if (!outcome && ctr != 3'd0) ctr--;
              if (ctr != entries[prov][block.index.row[prov]][k].ctr) events.changed = 1'b1;
              entries[prov][block.index.row[prov]][k].ctr = ctr;
            end
          end

          // useful bit
          if (prov != 0 && prov_taken != meta.alt_taken)
            useful[prov][block.index.row[prov]][k] = prov_taken == outcome;

          // use-alternate
          if (prov != 0 && prov_weak && prov_taken != meta.alt_taken) begin
            if (meta.alt_taken == outcome && use_alt != 4'd15) use_alt++;
            if (meta.alt_taken != outcome && use_alt != 4'd0) use_alt--;
          end

          // allocation
          if (meta.final_taken != outcome && prov < 4) begin
            found = candidates(block, k);
            if (found == '0) begin
              events.alloc_fail = 1'b1;
              tick++;
              if (tick == RQ_FE_TICK_MAX) begin
                clear = 1'b1;
                tick  = '0;
              end
            end else begin
              int first = 0;
              int second = 0;
              int pick;
              for (int j = 1; j <= 4; j++) begin
                if (found[j] && first == 0) first = j;
                else if (found[j] && second == 0) second = j;
              end
              pick = lfsr[0] && second != 0 ? second : first;
              if (write) begin
                tage_entry_t entry = '{
                    tag: 11'(block.index.tag[pick]),
                    ctr: outcome ? 3'd4 : 3'd3
                };
                if (entry.tag != entries[pick][block.index.row[pick]][k].tag ||
                    entry.ctr != entries[pick][block.index.row[pick]][k].ctr)
                  events.changed = 1'b1;
                entries[pick][block.index.row[pick]][k] = entry;
              end
              useful[pick][block.index.row[pick]][k] = 1'b0;
              if (tick != 0) tick--;
              step_lfsr();
              events.alloc = 1'b1;
            end
          end
        end
      end

      if (clear) begin
        foreach (useful[i, r, k]) useful[i][r][k] = 1'b0;
        events.clear = 1'b1;
      end

      if (events.write) writes++;
      if (events.alloc) allocs++;
      if (events.alloc_fail) alloc_fails++;
      if (events.clear) clears++;
      return events;
    endfunction
  endclass

  // BTB

  typedef struct {
    bit valid;
    bit [RQ_FE_BTB_TAG_W-1:0] tag;
    bit [1:0] slot;
    btype_t btype;
    vpc_t target;
  } btb_way_t;

  typedef struct {
    bit [3:0] hit;
    int way[4];
    btype_t btype[4];
    vpc_t target[4];
  } btb_lookup_t;

  class rq_fe_btb_model;
    btb_way_t ways[BTB_SETS][RQ_FE_BTB_WAYS];
    bit [1:0] pointer[BTB_SETS];

    function new();
      reset();
      for (int s = 0; s < BTB_SETS; s++) walk_set(s);
    endfunction

    function void reset();
      foreach (pointer[s]) pointer[s] = '0;
    endfunction

    function void walk_set(int set);
      for (int w = 0; w < RQ_FE_BTB_WAYS; w++) ways[set][w] = '{default: 0};
    endfunction

    function bit holds(int set, int way, int tag, int slot);
      btb_way_t entry = ways[set][way];
      return entry.valid && entry.tag == 12'(tag) && entry.slot == 2'(slot);
    endfunction

    // the lowest hitting way of each slot from the start slot
    function btb_lookup_t lookup(int set, int tag, int start);
      btb_lookup_t result;
      result.hit = '0;
      for (int k = 0; k < 4; k++) begin
        result.way[k] = 0;
        result.btype[k] = '0;
        result.target[k] = '0;
        if (k >= start) begin
          for (int w = 0; w < RQ_FE_BTB_WAYS; w++) begin
            if (!result.hit[k] && holds(set, w, tag, k)) begin
              result.hit[k] = 1'b1;
              result.way[k] = w;
              result.btype[k] = ways[set][w].btype;
              result.target[k] = ways[set][w].target;
            end
          end
        end
      end
      return result;
    endfunction

    // returns whether a way was written, and which
    function bit insert(int set, int tag, int slot, btype_t btype, vpc_t target, output int way);
      way = -1;
      for (int w = 0; w < RQ_FE_BTB_WAYS; w++) if (holds(set, w, tag, slot)) return 1'b0;
      for (int w = 0; w < RQ_FE_BTB_WAYS; w++) if (way < 0 && !ways[set][w].valid) way = w;
      if (way < 0) begin
        way = pointer[set];
        pointer[set]++;
      end
      ways[set][way] = '{valid: 1'b1, tag: 12'(tag), slot: 2'(slot), btype: btype, target: target};
      return 1'b1;
    endfunction

    function bit correct(int set, int tag, int way, int slot, btype_t btype, vpc_t target);
      if (!holds(set, way, tag, slot)) return 1'b0;
      ways[set][way].btype  = btype;
      ways[set][way].target = target;
      return 1'b1;
    endfunction

    function bit invalidate(int set, int tag, int way, int slot);
      if (!holds(set, way, tag, slot)) return 1'b0;
      ways[set][way] = '{default: 0};
      return 1'b1;
    endfunction

    // one training write of kind RQ_FE_BTB_*
    function bit write(int kind, int set, int tag, int way, int slot, btype_t btype, vpc_t target);
      int inserted_way;
      case (kind)
        RQ_FE_BTB_INSERT: return insert(set, tag, slot, btype, target, inserted_way);
        RQ_FE_BTB_CORRECT: return correct(set, tag, way, slot, btype, target);
        RQ_FE_BTB_INVALIDATE: return invalidate(set, tag, way, slot);
        default: return 1'b0;
      endcase
    endfunction
  endclass

  // return stack, committed part only

  class rq_fe_ras_model;
    vpc_t stack[RAS_ENTRIES];
    int top_pos;

    function new();
      foreach (stack[p]) stack[p] = '0;
      top_pos = 0;
    endfunction

    function vpc_t top();
      return stack[top_pos];
    endfunction

    function void apply(bit [RQ_FE_RAS_OP_W-1:0] op, vpc_t addr);
      case (op)
        RQ_FE_RAS_PUSH: begin
          top_pos = (top_pos + 1) % RAS_ENTRIES;
          stack[top_pos] = addr;
        end
        RQ_FE_RAS_POP: top_pos = (top_pos + RAS_ENTRIES - 1) % RAS_ENTRIES;
        RQ_FE_RAS_POPPUSH: stack[top_pos] = addr;
        default: ;
      endcase
    endfunction
  endclass

  // A reference names a committed position (push 0) or the push of an FTQ
  // entry (push 1).
  typedef struct packed {
    bit push;
    bit [15:0] index;
  } ras_ref_t;

  function automatic ras_ref_t ras_position(int position);
    return '{push: 1'b0, index: 16'(position)};
  endfunction

  function automatic ras_ref_t ras_push_of(int id);
    return '{push: 1'b1, index: 16'(id)};
  endfunction

  // the whole return stack: the committed part below, and per FTQ id the
  // checkpoint, action, push address and link of its block

  class rq_fe_ras_ref_model extends rq_fe_ras_model;
    int ftq_entries;
    ras_ref_t top_ref;
    ras_ref_t checkpoint[];
    ras_ref_t link[];
    bit [RQ_FE_RAS_OP_W-1:0] action[];
    vpc_t push_addr[];

    function new(int ftq_entries);
      super.new();
      this.ftq_entries = ftq_entries;
      checkpoint = new[ftq_entries];
      link = new[ftq_entries];
      action = new[ftq_entries];
      push_addr = new[ftq_entries];
      reset();
    endfunction

    function void reset();
      foreach (stack[p]) stack[p] = '0;
      top_pos = 0;
      top_ref = ras_position(0);
      for (int id = 0; id < ftq_entries; id++) begin
        checkpoint[id] = ras_position(0);
        link[id] = ras_position(0);
        action[id] = RQ_FE_RAS_NONE;
        push_addr[id] = '0;
      end
    endfunction

    function vpc_t address(ras_ref_t where);
      return where.push ? push_addr[where.index] : stack[where.index];
    endfunction

    function vpc_t top_address();
      return address(top_ref);
    endfunction

    function ras_ref_t below(ras_ref_t where);
      if (where.push) return link[where.index];
      return ras_position((int'(where.index) + RAS_ENTRIES - 1) % RAS_ENTRIES);
    endfunction

    // the action of block id on the top, which replaces any earlier one
    function void act(int id, bit [RQ_FE_RAS_OP_W-1:0] op, vpc_t addr);
      action[id] = op;
      if (op == RQ_FE_RAS_POP || op == RQ_FE_RAS_POPPUSH) top_ref = below(top_ref);
      if (op == RQ_FE_RAS_PUSH || op == RQ_FE_RAS_POPPUSH) begin
        push_addr[id] = addr;
        link[id] = top_ref;
        top_ref = ras_push_of(id);
      end
    endfunction

    function bit pushes(int id);
      return action[id] == RQ_FE_RAS_PUSH || action[id] == RQ_FE_RAS_POPPUSH;
    endfunction

    // P1 write of block id
    function void predict(int id, bit [RQ_FE_RAS_OP_W-1:0] op, vpc_t addr);
      checkpoint[id] = top_ref;
      act(id, op, addr);
    endfunction

    // redirect or flush of block id
    function void fix(int id, bit [RQ_FE_RAS_OP_W-1:0] op, vpc_t addr);
      top_ref = checkpoint[id];
      act(id, op, addr);
    endfunction

    // Training of block id. Call it after the cycle's P1 write or fix, so the
    // references written in that cycle are turned too.
    function void train(int id);
      ras_ref_t pushed = ras_push_of(id);
      ras_ref_t here;
      apply(action[id], push_addr[id]);
      if (!pushes(id)) return;
      here = ras_position(top_pos);
      if (top_ref == pushed) top_ref = here;
      for (int other = 0; other < ftq_entries; other++) begin
        if (checkpoint[other] == pushed) checkpoint[other] = here;
        if (link[other] == pushed) link[other] = here;
      end
    endfunction
  endclass

  // The predictor updated without delay, fed with the committed path. Each
  // block is predicted as P1 does and trained as soon as it ends. A block
  // ends at its first slot predicted taken or at slot 3, or earlier where the
  // outcome differs from the prediction, as a redirect would end it.
  class rq_fe_pred_model;
    int unsigned insns, cond_branches, cond_mispredicts;
    int unsigned blocks, redirects;

    rq_fe_tage_model tage;
    rq_fe_btb_model btb;
    rq_fe_ras_model ras;

    hist_t hist;
    hist_t hist_prev;

    // the open block and its prediction
    bit open;
    longint unsigned last_pc;
    int start_slot;
    int set;
    int tag;
    tage_index_t index;
    tage_pred_t tage_pred;
    btb_lookup_t btb_pred;
    bit [3:0] slot_taken;
    int pred_end;
    bit pred_taken;
    vpc_t pred_target;

    function new();
      tage = new();
      btb = new();
      ras = new();
      hist = '0;
      hist_prev = '0;
      open = 1'b0;
    endfunction

    function bit cond_hit(int k);
      return btb_pred.hit[k] && btb_pred.btype[k] == RQ_FE_TYPE_COND;
    endfunction

    // P1 of a block starting at pc, indexed with the history before the
    // previous block
    function void predict(longint unsigned pc);
      chunk_t chunk = chunk_t'(pc >> 4);
      start_slot = int'(pc[3:2]);
      set = btb_set(chunk);
      tag = btb_tag(chunk);
      index = tage_index(chunk, hist_prev);
      tage_pred = tage.predict(index);
      btb_pred = btb.lookup(set, tag, start_slot);

      slot_taken = '0;
      pred_end = 3;
      pred_taken = 1'b0;
      pred_target = vpc_t'(((pc >> 4) + 1) << 2);
      for (int k = start_slot; k < 4 && !pred_taken; k++) begin
        if (btb_pred.hit[k]) begin
          slot_taken[k] = btb_pred.btype[k] != RQ_FE_TYPE_COND || tage_pred.taken[k];
          if (slot_taken[k]) begin
            pred_end = k;
            pred_taken = 1'b1;
            pred_target = is_return(btb_pred.btype[k]) ? ras.top() : btb_pred.target[k];
          end
        end
      end
      open = 1'b1;
      blocks++;
    endfunction

    // Training of the block ending at slot last, then the history and the
    // committed stack as the redirect (or the prediction) leaves them.
    function void finish(int last, bit taken, vpc_t target, btype_t pd_type, bit redirected,
                         longint unsigned end_pc);
      tage_train_t trained;
      bit [RQ_FE_BTB_KIND_W-1:0] kind;
      bit changes;
      bit [RQ_FE_RAS_OP_W-1:0] action;
      hist_t hist_before = hist;

      // TAGE slots: those the BTB knew as cond, not taken before the end
      trained.slots = '0;
      trained.taken = '0;
      trained.index = index;
      for (int k = 0; k < 4; k++) begin
        trained.meta[k] = tage_pred.meta[k];
        if (k >= start_slot && k <= last && cond_hit(k)) begin
          trained.slots[k] = 1'b1;
          trained.taken[k] = k == last ? taken : 1'b0;
        end
      end

      kind = btb_training_kind(taken, btb_pred.hit[last], last == pred_end && pred_taken, btb_pred.btype[last],
                               pd_type, target != pred_target);

      changes = tage.changes_array(trained) || kind != RQ_FE_BTB_NOP;
      void'(tage.train(trained, changes));
      void'(btb.write(kind, set, tag, btb_pred.way[last], last, pd_type, target));

      // return stack: the redirected instruction's own type replaces the
      // predicted action
      if (redirected) action = stack_action(pd_type);
      else action = pred_taken ? stack_action(btb_pred.btype[pred_end]) : RQ_FE_RAS_NONE;
      ras.apply(action, vpc_t'((end_pc + 4) >> 2));

      // history
      for (int k = start_slot; k < last; k++) if (cond_hit(k)) hist = {hist[62:0], 1'b0};
      if (redirected) begin
        if (pd_type == RQ_FE_TYPE_COND) hist = {hist[62:0], taken};
      end else if (cond_hit(last)) hist = {hist[62:0], taken};
      hist_prev = hist_before;

      if (redirected) redirects++;
      open = 1'b0;
    endfunction

    function void commit(longint unsigned pc, bit [31:0] word, longint unsigned next_pc);
      int slot = int'(pc[3:2]);
      btype_t pd_type = predecode(word);
      bit sequential = next_pc == pc + 4;
      bit taken;
      bit predicted;
      bit redirected;
      bit trap;

      // a stream that leaves the block without a jump ends it as a trap would
      if (open && pc != last_pc + 4)
        finish(int'(last_pc[3:2]), 1'b0, '0, RQ_FE_TYPE_NONE, 1'b1, last_pc);
      if (!open) predict(pc);
      insns++;

      // A jump is always taken. A next PC off the straight path at a
      // non-branch is a trap, which ends the block there, not taken.
      taken = pd_type >= RQ_FE_TYPE_JUMP || (pd_type == RQ_FE_TYPE_COND && !sequential);
      trap = pd_type == RQ_FE_TYPE_NONE && !sequential;
      predicted = slot_taken[slot];

      // The predicted direction is P1's for the slot, so a cond branch that
      // the BTB holds under another type counts as predicted taken.
      if (pd_type == RQ_FE_TYPE_COND) begin
        cond_branches++;
        if (predicted != taken) cond_mispredicts++;
      end

      // Predecode redirects a return predicted under another BTB type even
      // when the target is right, so its own type then sets stack and history.
      redirected = predicted != taken || trap ||
          (taken && vpc_t'(next_pc >> 2) != pred_target) ||
          (is_return(pd_type) && !is_return(btb_pred.btype[slot]));

      last_pc = pc;
      if (redirected || taken || slot == 3)
        finish(slot, taken, vpc_t'(next_pc >> 2), pd_type, redirected, pc);
    endfunction
  endclass

endpackage
