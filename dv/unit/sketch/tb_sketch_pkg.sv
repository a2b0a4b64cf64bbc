package tb_sketch_pkg;
  import shm_pkg::*;

  // cases the model took, for coverage
  typedef enum int {
    CASE_NONE,
    CASE_SKIPPED,
    CASE_HIT_NEW_BIT,
    CASE_HIT_BIT_SET,
    CASE_HIT_REPORTED,
    CASE_HIT_REPORTED_OLD,
    CASE_ALLOC_FREE,
    CASE_TAKE_LOWERED,
    CASE_TAKE_CAPPED,
    CASE_ALLOC_REPLACE,
    CASE_REFUSED_FREE,
    CASE_SPARED_REPORTED,
    CASE_BOTH_REPORTED,
    CASE_CANDIDATE_ESTABLISHED,
    CASE_CANDIDATE_ACTIVITY,
    CASE_CANDIDATE_NEWEST,
    CASE_CANDIDATE_OLDER,
    CASE_CANDIDATE_ONES,
    CASE_CANDIDATE_TIE,
    CASE_MISS_REFUSED,
    CASE_REFUSAL_STEP,
    CASE_REFUSAL_UNESTABLISHED,
    CASE_REFUSED_BESIDE_OPEN,
    CASE_REFUSAL_SPENT,
    CASE_CLAIM_ADMITTED,
    CASE_CLAIM_REFUSED,
    CASE_CLAIM_WAITS,
    CASE_CLAIM_CLEARED,
    CASE_REPLACE_ESTABLISHED,
    CASE_REPLACE_LOWERED,
    CASE_ACTIVITY_RAISED,
    CASE_ACTIVITY_FULL,
    CASE_UNCOUNTED_REPORTED,
    CASE_UNTRACKED,
    CASE_CROSS_INSERTED,
    CASE_CROSS_REFUSED,
    CASE_RETRY_INSERTED,
    CASE_RETRY_REFUSED,
    CASE_RETRY_RESTAMP,
    CASE_REPORTED_AGED,
    CASE_OVERDUE_HEADER,
    CASE_SW_INSERT_HIT,
    CASE_SW_INSERT_MISS,
    CASE_SW_DELETE_HIT,
    CASE_SW_DELETE_MISS,
    CASE_SW_READ_HIT,
    CASE_SW_READ_MISS,
    CASE_SW_BLACKLIST,
    CASE_SW_INSERT_OLD,
    CASE_SCAN_CLEARED,
    CASE_SCAN_UNCHANGED,
    CASE_SCAN_OVERDUE,
    CASE_SCAN_RETIRED,
    CASE_INIT,
    CASE_COUNT
  } sk_case_e;

  typedef struct {
    sk_case_e            cases[$];
    sk_outcome_e         outcome;
    logic                insert_req;
    logic                retry;
    logic                sw_done;
    sw_resp_t            sw_resp;
    logic                write_must;
    logic                write_may;
    logic [SK_SET_W-1:0] set;
    sk_claim_t           claim;
    sk_row_t             row;
  } sk_expect_t;

  // invalid slots read as empty, so only valid slots must agree in full
  function automatic bit same_state(sk_row_t a, sk_row_t b);
    for (int w = 0; w < SK_WAYS; w++) begin
      if (a[w].valid != b[w].valid) return 0;
      if (a[w].valid && (a[w] != b[w])) return 0;
    end
    return 1;
  endfunction

  // the tag of an invalid claim is never read
  function automatic bit same_claim(sk_claim_t a, sk_claim_t b);
    return (a.valid == b.valid) && (!a.valid || (a.tag == b.tag));
  endfunction

  function automatic string row_text(sk_claim_t claim, sk_row_t r);
    string text = $sformatf(" c[v%0d t%0x]", claim.valid, claim.tag);
    for (int w = 0; w < SK_WAYS; w++) begin
      text = {
        text,
        $sformatf(
            " w%0d[v%0d r%0d a%0d n%0d s%02x fp%08x bm%0x]",
            w,
            r[w].valid,
            r[w].reported,
            r[w].activity,
            r[w].newest,
            r[w].stamp,
            r[w].fp,
            r[w].bitmap
        )
      };
    end
    return text;
  endfunction

  /* verilator lint_off DECLFILENAME */  // the model class belongs to the testbench package
  class sketch_model;
    /* verilator lint_on DECLFILENAME */
    sk_row_t rows[SK_SETS];
    sk_claim_t claims[SK_SETS];
    bit defined[SK_SETS];
    int undefined_reads;

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < SK_SETS; s++) begin
        defined[s] = 0;
        rows[s] = '0;
        claims[s] = '0;
      end
      undefined_reads = 0;
    endfunction

    // lowest way that is not held, else the way with fewer ones, way 0 on a tie
    local function int victim(sk_row_t r, bit held[SK_WAYS]);
      for (int w = 0; w < SK_WAYS; w++) begin
        if (!held[w]) return w;
      end
      return ($countones(r[1].bitmap) < $countones(r[0].bitmap)) ? 1 : 0;
    endfunction

    // candidate of an admitted miss when both ways are held and not both reported
    local function int candidate(sk_row_t r, int threshold, output sk_case_e reason,
                                 output bit established_way[SK_WAYS]);
      int ones[SK_WAYS];
      bit established[SK_WAYS];
      int way;
      for (int w = 0; w < SK_WAYS; w++) begin
        ones[w] = $countones(r[w].bitmap);
        established[w] = r[w].reported || (ones[w] >= threshold / 3);
        established_way[w] = established[w];
      end

      if (r[0].reported != r[1].reported) begin
        way = r[0].reported ? 1 : 0;
        reason = CASE_SPARED_REPORTED;
      end else if (established[0] != established[1]) begin
        way = established[0] ? 1 : 0;
        reason = CASE_CANDIDATE_ESTABLISHED;
      end else if (r[0].activity != r[1].activity) begin
        way = (r[1].activity < r[0].activity) ? 1 : 0;
        reason = CASE_CANDIDATE_ACTIVITY;
      end else if (!established[0] && (r[0].activity == '0)) begin
        // of two ways that are not established and not active, the older one
        way = r[0].newest ? 1 : 0;
        reason = r[0].newest ? CASE_CANDIDATE_NEWEST : CASE_CANDIDATE_OLDER;
      end else if (ones[0] != ones[1]) begin
        way = (ones[1] < ones[0]) ? 1 : 0;
        reason = CASE_CANDIDATE_ONES;
      end else begin
        way = 0;
        reason = CASE_CANDIDATE_TIE;
      end
      return way;
    endfunction

    /* verilator lint_off UNUSEDSIGNAL */  // items and commands carry fields of other units
    function sk_expect_t step(item_t item, logic listed, logic can_insert,
                              logic [CNT_W-1:0] threshold, sw_cmd_t cmd);
      sk_expect_t e;
      sk_row_t r;
      sk_row_t prior;
      sk_claim_t claim;
      sk_claim_t prior_claim;
      bit claimed;
      sk_slot_t fresh_slot;
      bit held[SK_WAYS];
      bit stamp_old[SK_WAYS];
      bit aged[SK_WAYS];
      bit overdue;
      logic [SK_SET_W-1:0] set;
      int hit_way;
      int way;
      int count;
      bit crossing;
      bit new_bit;
      bit refused;
      bit free;
      bit start;
      bit established[SK_WAYS];
      sk_case_e reason;

      e.cases = {};
      e.outcome = SK_SKIPPED;
      e.insert_req = 0;
      e.retry = 0;
      e.sw_done = 0;
      e.sw_resp = '0;
      e.write_must = 0;
      e.write_may = 0;
      e.set = item.hash.sk_set;
      e.claim = '0;
      e.row = '0;
      if (!item.valid) return e;

      set = item.hash.sk_set;
      if (!defined[set] && item.sk_read) undefined_reads++;
      r = rows[set];
      prior = r;
      claim = claims[set];
      prior_claim = claim;
      claimed = claim.valid && (claim.tag == item.hash.fp[SK_CLAIM_BITS-1:0]);

      // held slots and hit
      if (item.hash.sk_set < item.ctx.sweep_pos) overdue = item.ctx.cur_pass_old;
      else overdue = item.ctx.prev_pass_old;
      hit_way = -1;
      for (int w = 0; w < SK_WAYS; w++) begin
        stamp_old[w] = r[w].stamp != item.ctx.epoch;
        aged[w] = 8'(item.ctx.epoch - r[w].stamp) >= 8'd128;
        held[w] = r[w].valid && !overdue && (!stamp_old[w] || (r[w].reported && !aged[w]));
        if (held[w] && (r[w].fp == item.hash.fp) && (hit_way < 0)) hit_way = w;
      end

      fresh_slot.valid = 1;
      fresh_slot.reported = 0;
      fresh_slot.activity = '0;
      fresh_slot.newest = 1;
      fresh_slot.stamp = item.ctx.epoch;
      fresh_slot.fp = item.hash.fp;
      fresh_slot.bitmap = '0;

      case (item.ctx.kind)
        ITEM_INIT: begin
          e.cases.push_back(CASE_INIT);
          r = '0;
          claim = '0;
          e.write_must = 1;
        end

        ITEM_SCAN: begin
          if (item.ctx.scan_sk) begin
            if (overdue) e.cases.push_back(CASE_SCAN_OVERDUE);
            for (int w = 0; w < SK_WAYS; w++) begin
              if (r[w].valid && (overdue || aged[w])) begin
                if (r[w].reported && !overdue) e.cases.push_back(CASE_SCAN_RETIRED);
                r[w].valid = 0;
              end
            end
          end
        end

        ITEM_SW: begin
          e.cases.push_back(CASE_SW_BLACKLIST);
          if (cmd.op inside {OP_SK_INSERT, OP_SK_DELETE, OP_SK_READ}) begin
            e.cases[0] = sk_case_e'(int'(CASE_SW_INSERT_HIT) + 2 * (int'(cmd.op) - int'(OP_SK_INSERT)) +
                                    ((hit_way >= 0) ? 0 : 1));
            e.sw_done = 1;
            e.sw_resp.set = 16'(item.hash.sk_set);
            e.sw_resp.result = (hit_way >= 0) ? RES_OK : RES_NOT_FOUND;
          end
          case (cmd.op)
            OP_SK_INSERT: begin
              e.sw_resp.result = RES_OK;
              e.write_may = 1;
              if (hit_way >= 0) begin
                // the stamp is renewed as well, because a reported slot with an old stamp would
                // otherwise read as empty once its flag is cleared
                if (stamp_old[hit_way]) e.cases.push_back(CASE_SW_INSERT_OLD);
                r[hit_way].bitmap = cmd.bitmap;
                r[hit_way].reported = 0;
                r[hit_way].activity = '0;
                r[hit_way].newest = 0;
                r[hit_way].stamp = item.ctx.epoch;
                e.sw_resp.way = 2'(hit_way);
              end else begin
                way = victim(r, held);
                r[way] = fresh_slot;
                r[way].newest = 0;
                r[way].bitmap = cmd.bitmap;
                e.sw_resp.way = 2'(way);
              end
            end
            OP_SK_DELETE: begin
              if (hit_way >= 0) begin
                r[hit_way].valid = 0;
                e.sw_resp.way = 2'(hit_way);
              end
            end
            OP_SK_READ: begin
              if (hit_way >= 0) begin
                e.sw_resp.way = 2'(hit_way);
                e.sw_resp.count = CNT_W'($countones(r[hit_way].bitmap));
                e.sw_resp.reported = r[hit_way].reported;
                e.sw_resp.stamp = r[hit_way].stamp;
                e.sw_resp.bitmap = r[hit_way].bitmap;
              end
            end
            default: ;
          endcase
        end

        default: begin
          e.cases.push_back(CASE_SKIPPED);
          if (!listed) begin
            e.cases.delete();
            if (overdue) e.cases.push_back(CASE_OVERDUE_HEADER);
            for (int w = 0; w < SK_WAYS; w++) begin
              if (r[w].valid && r[w].reported && (r[w].fp == item.hash.fp) && !overdue && aged[w])
                e.cases.push_back(CASE_REPORTED_AGED);
            end
            if ((hit_way >= 0) && r[hit_way].reported) begin
              e.cases.push_back(stamp_old[hit_way] ? CASE_HIT_REPORTED_OLD : CASE_HIT_REPORTED);
              if (!item.counted) e.cases.push_back(CASE_UNCOUNTED_REPORTED);
              e.outcome = SK_REPORTED;
              e.insert_req = 1;
              e.retry = 1;
              if (can_insert) begin
                e.cases.push_back(CASE_RETRY_INSERTED);
                r[hit_way].valid = 0;
                e.write_may = 1;
              end else if (stamp_old[hit_way]) begin
                e.cases.push_back(CASE_RETRY_RESTAMP);
                r[hit_way].stamp = item.ctx.epoch;
                e.write_may = 1;
              end else begin
                e.cases.push_back(CASE_RETRY_REFUSED);
              end
            end else if (!item.counted) begin
              e.cases.push_back(CASE_SKIPPED);
            end else begin
              way = hit_way;
              free = 0;
              if ((way < 0) && (item.hash.admit || claimed)) begin
                if (!item.hash.admit) e.cases.push_back(CASE_CLAIM_ADMITTED);
                if (!held[0] || !held[1]) begin
                  e.cases.push_back(CASE_ALLOC_FREE);
                  way = victim(r, held);
                  free = 1;
                  if (held[1-way] && (r[1-way].activity != '0))
                    e.cases.push_back(CASE_TAKE_LOWERED);
                  if (r[1-way].activity > 1) e.cases.push_back(CASE_TAKE_CAPPED);
                end else if (r[0].reported && r[1].reported) begin
                  e.cases.push_back(CASE_BOTH_REPORTED);
                end else begin
                  way = candidate(r, int'(threshold), reason, established);
                  e.cases.push_back(reason);
                  refused = r[way].activity != '0;
                  if (refused && !item.hash.admit && established[1-way]) begin
                    // a header admitted only by the claim waits beside an established way
                    e.cases.push_back(CASE_CLAIM_WAITS);
                    way = -1;
                  end else if (refused) begin
                    // a refused header lowers the candidate's activity and leaves its own claim
                    e.cases.push_back(CASE_MISS_REFUSED);
                    e.cases.push_back(established[way] ? CASE_REFUSAL_STEP :
                                                         CASE_REFUSAL_UNESTABLISHED);
                    if (!established[1-way]) e.cases.push_back(CASE_REFUSED_BESIDE_OPEN);
                    if (!item.hash.admit) e.cases.push_back(CASE_CLAIM_REFUSED);
                    if (!established[way] && established[1-way]) begin
                      if (r[way].activity > 1) e.cases.push_back(CASE_REFUSAL_SPENT);
                      r[way].activity = '0;
                    end else begin
                      r[way].activity = r[way].activity - 1'b1;
                    end
                    claim.valid = 1'b1;
                    claim.tag = item.hash.fp[SK_CLAIM_BITS-1:0];
                    way = -1;
                  end else begin
                    e.cases.push_back(CASE_ALLOC_REPLACE);
                    if (established[0] && established[1])
                      e.cases.push_back(CASE_REPLACE_ESTABLISHED);
                    if (r[1-way].activity != '0) e.cases.push_back(CASE_REPLACE_LOWERED);
                  end
                end

                // a take caps the kept way at 1 and a replacement lowers it by one, and both clear
                // the claim
                if (way >= 0) begin
                  if (claim.valid && !claimed) e.cases.push_back(CASE_CLAIM_CLEARED);
                  if (free) begin
                    if (r[1-way].activity > 1) r[1-way].activity = 1;
                  end else if (r[1-way].activity != '0) begin
                    r[1-way].activity = r[1-way].activity - 1'b1;
                  end
                  start = free && held[1-way] && (r[1-way].activity != '0);
                  r[1-way].newest = 0;
                  r[way] = fresh_slot;
                  r[way].activity = SK_ACTIVITY_W'(start);
                  claim = '0;
                end
              end
              if (way < 0) begin
                if (!(item.hash.admit || claimed)) begin
                  e.cases.push_back((held[0] && held[1]) ? CASE_UNTRACKED : CASE_REFUSED_FREE);
                end
                e.outcome = SK_UNTRACKED;
              end else begin
                new_bit = !r[way].bitmap[item.hash.bit_index];
                if (hit_way >= 0) begin
                  e.cases.push_back(new_bit ? CASE_HIT_NEW_BIT : CASE_HIT_BIT_SET);
                end
                // a new bit of a held slot raises its activity
                if ((hit_way >= 0) && new_bit) begin
                  if (r[way].activity == SK_ACTIVITY_W'(SK_ACTIVITY_MAX)) begin
                    e.cases.push_back(CASE_ACTIVITY_FULL);
                  end else begin
                    e.cases.push_back(CASE_ACTIVITY_RAISED);
                    r[way].activity = r[way].activity + 1'b1;
                  end
                end
                e.write_may = (hit_way < 0) || new_bit;
                r[way].bitmap[item.hash.bit_index] = 1'b1;
                count = $countones(r[way].bitmap);
                crossing = count >= int'(threshold);
                e.outcome = crossing ? SK_CROSSING : SK_COUNTED;
                e.insert_req = crossing;
                e.write_may = e.write_may || crossing;
                if (crossing)
                  e.cases.push_back(can_insert ? CASE_CROSS_INSERTED : CASE_CROSS_REFUSED);
                if (crossing && can_insert) r[way].valid = 0;
                if (crossing && !can_insert) r[way].reported = 1;
              end
            end
          end
        end
      endcase

      if (item.ctx.kind != ITEM_INIT) begin
        e.write_must = !same_state(prior, r) || !same_claim(prior_claim, claim);
      end
      if ((item.ctx.kind == ITEM_SCAN) && item.ctx.scan_sk) begin
        e.cases.push_back(e.write_must ? CASE_SCAN_CLEARED : CASE_SCAN_UNCHANGED);
      end
      e.write_may = e.write_may || e.write_must;
      e.claim = claim;
      e.row = r;
      rows[set] = r;
      claims[set] = claim;
      if (item.ctx.kind == ITEM_INIT) defined[set] = 1;
      return e;
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */
  endclass

endpackage
