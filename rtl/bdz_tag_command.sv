// =============================================================================
// bdz_tag_command.sv : commands and tracker updates of one outcome
// =============================================================================

module bdz_tag_command
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384
) (
    // outcome and lookup
    input action_e                    i_action,
    input logic                       i_cancel,
    // the action decodes the lookup's other fields
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t                    i_lk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_is_req,
    input logic                       i_wr,
    input logic                       i_full_sector,
    input logic    [SECTOR_IDX_W-1:0] i_sector,
    input logic    [     SECTORS-1:0] i_sector_bit,
    input logic                       i_ch,
    input logic    [       WAY_W-1:0] i_hit_way,
    input logic    [    NUM_WAYS-1:0] i_ue,
    input logic    [       WAY_W-1:0] i_ue_way,
    input logic    [    NUM_WAYS-1:0] i_ce,
    input logic    [       WAY_W-1:0] i_ce_way,
    input logic                       i_ce_fix,
    input logic                       i_alloc_on_touch,

    // tracker entries
    input logic [MT_W-1:0] i_own_id,
    input logic [MT_W-1:0] i_new_id,
    input logic [MT_W-1:0] i_vic_id,
    input logic            i_rearm,
    input logic [MT_W-1:0] i_line_own_id,
    input logic [MT_W-1:0] i_line_free_id,

    // victim and maintenance target
    input logic [    WAY_W-1:0] i_victim_way,
    input logic                 i_victim_valid,
    input logic [  SECTORS-1:0] i_victim_dirty,
    input logic [     SB_W-1:0] i_victim_sb,
    input logic [    WAY_W-1:0] i_maint_way,
    input logic [  SECTORS-1:0] i_maint_dirty,
    input logic [     SB_W-1:0] i_maint_sb,
    input logic [SET_W_MAX-1:0] i_held_set,
    input logic                 i_line_lost,

    // prefetch
    input logic [SECTOR_IDX_W-1:0] i_pf_cand_sector,
    input logic [       WAY_W-1:0] i_pf_way,
    input logic [        MT_W-1:0] i_pf_entry,
    input logic [     SECTORS-1:0] i_pf_bit,
    input logic [     SECTORS-1:0] i_pf_kept_bit,
    input logic                    i_pf_issue,

    // pseudo-LRU touch
    output logic             o_plru_hit,
    output logic [WAY_W-1:0] o_plru_way,

    // commands
    output logic                  o_chq_valid,
    output chq_t                  o_chq,
    output logic    [        1:0] o_farq_valid,
    output farq_t   [        1:0] o_farq,
    output logic                  o_rowwr_valid,
    output rowwr_t                o_rowwr,
    output logic                  o_evict_valid,
    output evict_t                o_evict,
    output logic                  o_errrsp_valid,
    output errrsp_t               o_errrsp,
    output logic                  o_drop_valid,
    output logic    [WSLOT_W-1:0] o_drop_wslot,
    output logic                  o_touch_upd_valid,
    output logic    [   SB_W-1:0] o_touch_upd_sb,

    // miss tracker
    output logic                     o_alloc_valid,
    output mt_alloc_t                o_alloc,
    output logic                     o_victim_valid,
    output mt_alloc_t                o_victim,
    output logic                     o_merge_valid,
    output logic       [   MT_W-1:0] o_merge_id,
    output logic       [SECTORS-1:0] o_merge_mask,
    output logic                     o_join_valid,
    output logic       [   MT_W-1:0] o_join_id,
    output wait_word_t               o_join_word,

    // outcome summary
    output logic       o_used_chq,
    output logic       o_used_farq,
    output logic       o_wdone,
    output logic       o_wdone_err,
    output logic       o_ev_alloc,
    output err_event_t o_err_event
);

  localparam bit DRAM_TAGS = NUM_SETS > TAG_CACHE_SETS;
  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = DRAM_TAGS ? $clog2(TAG_CACHE_SETS) : SET_W;

  always_comb begin
    o_plru_hit             = 1'b0;
    o_plru_way             = i_hit_way;
    o_chq_valid            = 1'b0;
    o_chq                  = '0;
    o_farq_valid           = '0;
    o_farq                 = '0;
    o_rowwr_valid          = 1'b0;
    o_rowwr                = '0;
    o_evict_valid          = 1'b0;
    o_evict                = '0;
    o_errrsp_valid         = 1'b0;
    o_errrsp               = '0;
    o_alloc_valid          = 1'b0;
    o_alloc                = '0;
    o_victim_valid         = 1'b0;
    o_victim               = '0;
    o_merge_valid          = 1'b0;
    o_merge_id             = i_own_id;
    o_merge_mask           = i_sector_bit | i_pf_bit;
    o_join_valid           = 1'b0;
    o_join_id              = i_own_id;
    o_join_word            = '{is_maint: i_lk.kind == LK_MAINT, req: i_lk.req, maint: i_lk.maint};
    o_drop_valid           = 1'b0;
    o_drop_wslot           = i_lk.req.wslot;
    o_used_chq             = 1'b0;
    o_used_farq            = 1'b0;
    o_wdone                = 1'b0;
    o_wdone_err            = 1'b0;
    o_ev_alloc             = 1'b0;
    o_touch_upd_valid      = 1'b0;
    o_touch_upd_sb         = i_lk.sb;
    o_err_event            = '0;
    o_err_event.set        = i_lk.set;
    o_err_event.saddr      = i_lk.req.req.saddr;

    // common command fields
    o_chq.near             = near_of(i_lk.set, i_hit_way, i_sector, SET_W);
    o_chq.wslot            = i_lk.req.wslot;
    o_chq.port             = i_lk.req.port;
    o_chq.rslot            = i_lk.req.req.rslot;
    o_chq.dest             = DEST_HOST;
    o_chq.saddr            = i_lk.req.req.saddr;
    o_farq[0].saddr        = i_lk.req.req.saddr;
    o_farq[0].near         = near_of(i_lk.set, i_hit_way, i_sector, SET_W);
    o_farq[0].mt_entry     = i_new_id;
    o_farq[0].demand_read  = !i_wr;
    o_farq[0].demand_write = i_wr;
    o_farq[0].port         = i_lk.req.port;
    o_farq[0].rslot        = i_lk.req.req.rslot;
    o_farq[0].wslot        = i_lk.req.wslot;
    o_farq[0].kind         = FAR_FILL;
    o_farq[1].kind         = FAR_PREFETCH;
    o_farq[1].saddr        = {i_lk.sb, i_pf_cand_sector};
    o_farq[1].near         = near_of(i_lk.set, i_pf_way, i_pf_cand_sector, SET_W);
    o_farq[1].mt_entry     = i_pf_entry;

    // tracker entry for a fill or merge on a resident superblock
    o_alloc.id             = i_new_id;
    o_alloc.rearm          = i_rearm;
    o_alloc.kind           = MT_FILL;
    o_alloc.sb             = i_lk.sb;
    o_alloc.set            = i_lk.set;
    o_alloc.way            = i_hit_way;
    o_alloc.has_way        = 1'b1;
    o_alloc.pending        = i_sector_bit;
    o_alloc.row_ok         = 1'b1;
    o_alloc.wb_wait        = 1'b0;
    o_alloc.ch             = i_ch;
    o_alloc.bank           = bank_of(i_lk.set, i_hit_way, SET_W);

    if (!i_cancel || (i_action == A_UE)) begin
      unique case (i_action)
        A_UE: begin
          o_err_event.valid = 1'b1;
          o_err_event.kind  = ERR_TAG_UE;
          o_err_event.way   = i_ue_way;
          if (i_is_req && !i_wr) begin
            o_errrsp_valid = 1'b1;
            o_used_farq    = 1'b1;
            o_errrsp.port  = i_lk.req.port;
            o_errrsp.rslot = i_lk.req.req.rslot;
          end
          if (i_is_req && i_wr) begin
            o_drop_valid = 1'b1;
            o_wdone      = 1'b1;
            o_wdone_err  = 1'b1;
          end
        end
        A_JOIN: begin
          o_join_valid = 1'b1;
        end
        A_LINE_JOIN: begin
          o_join_valid = 1'b1;
          o_join_id    = i_line_own_id;
        end
        A_LINE_ALLOC: begin
          o_join_valid = 1'b1;
          o_join_id    = i_line_free_id;
        end
        A_LINE_REJOIN: begin
          o_join_valid = 1'b1;
          o_join_id    = i_lk.rp_entry;
        end
        A_LINE_READ: begin
          o_err_event.set = i_held_set;
          if (i_line_lost) begin
            o_err_event.valid = 1'b1;
            o_err_event.kind  = ERR_LINE_LOST;
            o_err_event.set   = SET_W_MAX'(i_lk.set[LINE_W-1:0]);
          end else if (i_ue != '0) begin
            o_err_event.valid = 1'b1;
            o_err_event.kind  = ERR_TAG_UE;
            o_err_event.way   = i_ue_way;
          end else if (i_ce != '0) begin
            o_err_event.valid = 1'b1;
            o_err_event.kind  = ERR_TAG_CE;
            o_err_event.way   = i_ce_way;
          end
        end
        A_READ_HIT: begin
          o_chq_valid      = 1'b1;
          o_chq.lookup_hit = 1'b1;
          o_used_chq       = 1'b1;
          o_plru_hit       = 1'b1;
        end
        A_WRITE_HIT: begin
          o_chq_valid      = 1'b1;
          o_chq.write      = 1'b1;
          o_chq.lookup_hit = 1'b1;
          o_used_chq       = 1'b1;
          o_plru_hit       = 1'b1;
          o_wdone          = 1'b1;
        end
        A_RMW: begin
          o_chq_valid      = 1'b1;
          o_chq.dest       = DEST_MERGE;
          o_chq.lookup_hit = 1'b1;
          o_chq.mt_entry   = i_new_id;
          o_used_chq       = 1'b1;
          o_alloc_valid    = 1'b1;
          o_alloc.kind     = MT_RMW;
          o_alloc.pending  = i_sector_bit;
          o_plru_hit       = 1'b1;
          o_wdone          = 1'b1;
        end
        A_WRITE_DIRECT: begin
          o_chq_valid = 1'b1;
          o_chq.write = 1'b1;
          o_used_chq  = 1'b1;
          o_plru_hit  = 1'b1;
          o_wdone     = 1'b1;
        end
        A_FILL: begin
          o_farq_valid[0] = 1'b1;
          o_used_farq     = 1'b1;
          o_alloc_valid   = 1'b1;
          o_alloc.pending = i_sector_bit | i_pf_kept_bit;
          o_plru_hit      = 1'b1;
          o_wdone         = i_wr;
        end
        A_MERGE: begin
          o_farq_valid[0]    = 1'b1;
          o_farq[0].mt_entry = i_own_id;
          o_used_farq        = 1'b1;
          o_merge_valid      = 1'b1;
          o_alloc.pending    = i_sector_bit | i_pf_kept_bit;
        end
        A_ALLOC: begin
          o_plru_hit     = 1'b1;
          o_plru_way     = i_victim_way;
          o_ev_alloc     = 1'b1;
          o_wdone        = i_wr;
          o_alloc_valid  = 1'b1;
          o_alloc.way    = i_victim_way;
          o_alloc.bank   = bank_of(i_lk.set, i_victim_way, SET_W);
          o_alloc.row_ok = !i_victim_valid;
          o_farq[0].near = near_of(i_lk.set, i_victim_way, i_sector, SET_W);
          if (i_wr && i_full_sector) begin
            o_alloc.pending  = i_sector_bit;
            o_rowwr_valid    = 1'b1;
            o_rowwr.near     = near_of(i_lk.set, i_victim_way, i_sector, SET_W);
            o_rowwr.mt_entry = i_new_id;
            o_rowwr.wslot    = i_lk.req.wslot;
          end else begin
            o_alloc.pending = i_sector_bit | i_pf_kept_bit;
            o_farq_valid[0] = 1'b1;
            o_used_farq     = 1'b1;
          end
          if (i_victim_valid) begin
            o_victim_valid    = 1'b1;
            o_victim.id       = i_vic_id;
            o_victim.kind     = MT_VICTIM;
            o_victim.sb       = i_victim_sb;
            o_victim.set      = i_lk.set;
            o_victim.way      = i_victim_way;
            o_victim.wb_wait  = 1'b1;
            o_victim.ch       = i_ch;
            o_victim.bank     = bank_of(i_lk.set, i_victim_way, SET_W);
            o_evict_valid     = 1'b1;
            o_evict.sb        = i_victim_sb;
            o_evict.near      = near_of(i_lk.set, i_victim_way, '0, SET_W);
            o_evict.dirty     = i_victim_dirty;
            o_evict.owner     = i_vic_id;
            o_evict.row_entry = i_new_id;
          end
        end
        A_BYPASS: begin
          o_farq_valid[0]   = 1'b1;
          o_farq[0].kind    = FAR_BYPASS;
          o_used_farq       = 1'b1;
          o_touch_upd_valid = i_alloc_on_touch;
        end
        A_AROUND: begin
          o_farq_valid[0]   = 1'b1;
          o_farq[0].kind    = FAR_AROUND;
          o_used_farq       = 1'b1;
          o_wdone           = 1'b1;
          o_touch_upd_valid = i_alloc_on_touch;
        end
        A_M_CLEAN: begin
          o_alloc_valid     = 1'b1;
          o_alloc.kind      = MT_CLEAN;
          o_alloc.sb        = i_maint_sb;
          o_alloc.way       = i_maint_way;
          o_alloc.pending   = '0;
          o_alloc.wb_wait   = 1'b1;
          o_alloc.bank      = bank_of(i_lk.set, i_maint_way, SET_W);
          o_evict_valid     = 1'b1;
          o_evict.sb        = i_maint_sb;
          o_evict.near      = near_of(i_lk.set, i_maint_way, '0, SET_W);
          o_evict.dirty     = i_maint_dirty;
          o_evict.owner     = i_new_id;
          o_evict.row_entry = i_new_id;
        end
        default: ;
      endcase
    end

    if (i_ce_fix) begin
      o_err_event.valid = 1'b1;
      o_err_event.kind  = ERR_TAG_CE;
      o_err_event.way   = i_ce_way;
    end
    o_farq_valid[1] = i_pf_issue;
  end

endmodule
