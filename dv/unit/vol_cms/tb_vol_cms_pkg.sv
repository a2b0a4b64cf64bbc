package tb_vol_cms_pkg;
  import shm_vol_pkg::*;

  localparam longint unsigned COUNT_LIMIT = (64'd1 << COUNT_W) - 64'd1;

  // cases the reference took, for coverage
  typedef enum int {
    CASE_NONE,
    CASE_HDR_COUNTED,
    CASE_HDR_LISTED_READ,
    CASE_HDR_LISTED_SKIP,
    CASE_HDR_STALE,
    CASE_HDR_OVERDUE,
    CASE_HDR_SATURATED,
    CASE_HDR_ZERO_INCR,
    CASE_CROSS,
    CASE_NO_CROSS_ONE_ROW,
    CASE_SW_READ,
    CASE_SW_OTHER,
    CASE_SCAN_AGED,
    CASE_SCAN_OVERDUE,
    CASE_SCAN_KEPT,
    CASE_SCAN_EMPTY_OLD,
    CASE_INIT,
    CASE_COUNT
  } cms_case_e;

  typedef struct {
    cms_case_e                          cases[$];
    logic                               crossed;
    logic                               estimate_valid;
    logic [COUNT_W-1:0]                 estimate;
    logic                               sw_done;
    cms_resp_t                          sw_resp;
    logic [CMS_ROWS-1:0]                write;
    logic [CMS_ROWS-1:0][CMS_IDX_W-1:0] index;
    cms_cell_t [CMS_ROWS-1:0]           data;
  } cms_expect_t;

  function automatic bit is_overdue(logic [CMS_IDX_W-1:0] index, item_t item);
    if (index < item.ctx.sweep_pos) return item.ctx.cur_pass_old;
    return item.ctx.prev_pass_old;
  endfunction

  /* verilator lint_off DECLFILENAME */  // the reference class belongs to the testbench package
  class cms_model;
    /* verilator lint_on DECLFILENAME */
    cms_cell_t cells[CMS_ROWS][CMS_DEPTH];
    bit defined[CMS_ROWS][CMS_DEPTH];
    int undefined_reads;

    function new();
      reset();
    endfunction

    // the table keeps its contents over a reset, but nothing may rely on them
    function void reset();
      for (int r = 0; r < CMS_ROWS; r++) begin
        for (int i = 0; i < CMS_DEPTH; i++) begin
          defined[r][i] = 0;
        end
      end
      undefined_reads = 0;
    endfunction

    function longint unsigned count_of(int row, logic [CMS_IDX_W-1:0] index, item_t item);
      cms_cell_t c = cells[row][index];
      if (!defined[row][index]) undefined_reads++;
      if (is_overdue(index, item) || (c.stamp != item.ctx.epoch)) return 0;
      return longint'(c.count);
    endfunction

    function cms_expect_t step(item_t item, logic listed, logic [THRESHOLD_BITS-1:0] threshold);
      cms_expect_t e;
      longint unsigned read[CMS_ROWS];
      longint unsigned updated[CMS_ROWS];
      longint unsigned low;
      logic [CMS_IDX_W-1:0] index;
      logic [STAMP_BITS-1:0] age;
      bit retire;
      bit any_stale;
      bit any_overdue;
      bit any_saturated;
      int reached;

      e.cases = {};
      e.crossed = 0;
      e.estimate_valid = 0;
      e.estimate = '0;
      e.sw_done = 0;
      e.sw_resp = '0;
      e.write = '0;
      e.index = item.hash.row_index;
      e.data = '0;
      if (!item.valid) return e;

      case (item.ctx.kind)
        ITEM_INIT: begin
          e.cases.push_back(CASE_INIT);
          for (int r = 0; r < CMS_ROWS; r++) begin
            e.write[r] = 1;
            e.data[r]  = '0;
          end
        end

        ITEM_SCAN: begin
          for (int r = 0; r < CMS_ROWS; r++) begin
            index = item.hash.row_index[r];
            if (!defined[r][index]) undefined_reads++;
            age = item.ctx.epoch - cells[r][index].stamp;
            retire = is_overdue(index, item) || (int'(age) >= STAMP_AGE_LIMIT);
            if (!retire) begin
              e.cases.push_back(CASE_SCAN_KEPT);
            end else if (cells[r][index].count == '0) begin
              e.cases.push_back(CASE_SCAN_EMPTY_OLD);
            end else begin
              e.cases.push_back(is_overdue(index, item) ? CASE_SCAN_OVERDUE : CASE_SCAN_AGED);
              e.write[r] = 1;
            end
            e.data[r].stamp = item.ctx.epoch;
            e.data[r].count = '0;
          end
        end

        ITEM_SW: begin
          if (!item.cms_read) begin
            e.cases.push_back(CASE_SW_OTHER);
          end else begin
            e.cases.push_back(CASE_SW_READ);
            low = COUNT_LIMIT;
            for (int r = 0; r < CMS_ROWS; r++) begin
              read[r] = count_of(r, item.hash.row_index[r], item);
              e.sw_resp.count[r] = COUNT_W'(read[r]);
              if (read[r] < low) low = read[r];
            end
            e.sw_resp.estimate = COUNT_W'(low);
            e.sw_done = 1;
            e.estimate_valid = 1;
            e.estimate = COUNT_W'(low);
          end
        end

        default: begin
          if (!item.cms_read) begin
            e.cases.push_back(CASE_HDR_LISTED_SKIP);
          end else begin
            any_stale = 0;
            any_overdue = 0;
            any_saturated = 0;
            reached = 0;
            low = COUNT_LIMIT;
            for (int r = 0; r < CMS_ROWS; r++) begin
              index   = item.hash.row_index[r];
              read[r] = count_of(r, index, item);
              if (is_overdue(index, item)) any_overdue = 1;
              else if (cells[r][index].stamp != item.ctx.epoch) any_stale = 1;
              updated[r] = read[r] + longint'(item.incr);
              if (updated[r] > COUNT_LIMIT) begin
                updated[r] = COUNT_LIMIT;
                any_saturated = 1;
              end
              if (updated[r] >= longint'(threshold)) reached++;
              if (updated[r] < low) low = updated[r];
              e.data[r].stamp = item.ctx.epoch;
              e.data[r].count = COUNT_W'(updated[r]);
              e.write[r] = !listed;
            end
            e.crossed = reached == CMS_ROWS;
            e.estimate_valid = 1;
            e.estimate = COUNT_W'(low);
            e.cases.push_back(listed ? CASE_HDR_LISTED_READ : CASE_HDR_COUNTED);
            if (any_stale) e.cases.push_back(CASE_HDR_STALE);
            if (any_overdue) e.cases.push_back(CASE_HDR_OVERDUE);
            if (any_saturated) e.cases.push_back(CASE_HDR_SATURATED);
            if (item.incr == '0) e.cases.push_back(CASE_HDR_ZERO_INCR);
            if (e.crossed) e.cases.push_back(CASE_CROSS);
            if (reached == CMS_ROWS - 1) e.cases.push_back(CASE_NO_CROSS_ONE_ROW);
          end
        end
      endcase

      for (int r = 0; r < CMS_ROWS; r++) begin
        if (e.write[r]) begin
          cells[r][item.hash.row_index[r]]   = e.data[r];
          defined[r][item.hash.row_index[r]] = 1;
        end
      end
      return e;
    endfunction
  endclass

endpackage
