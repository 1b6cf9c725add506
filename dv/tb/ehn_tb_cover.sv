// Test-plan cover points

module ehn_tb_cover
  import ehn_pkg::*;
#(
    // Cycles from a dirty snoop answer to the stash snoop of the same entry
    parameter int STASH_WINDOW = 1000
) (
    input logic i_clk,
    input logic i_rst_n,
    input node_id_t i_node_id,
    input cfg_t i_cfg,
    input logic i_drain_req,

    // Mesh flits
    input logic i_rxreq_valid,
    input req_flit_t i_rxreq,
    input logic i_rxrsp_valid,
    input rsp_flit_t i_rxrsp,
    input logic i_rxdat_valid,
    input dat_flit_t i_rxdat,
    input logic i_txreq_valid,
    input req_flit_t i_txreq,
    input logic i_txrsp_valid,
    input rsp_flit_t i_txrsp,
    input logic i_txsnp_valid,
    input snp_flit_t i_txsnp,

    // Unit boundaries in ehn_top
    input logic i_alloc_valid,
    input trk_alloc_t i_alloc,
    input logic i_retire_valid,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input logic i_fence_any,
    input logic i_fence_all,
    input logic i_sf_degrade_valid,
    input logic i_snp_done_valid,
    input snp_done_t i_snp_done,
    input logic i_monitor_rsp_valid,
    input monitor_rsp_t i_monitor_rsp,
    input logic [ERR_SOURCES-1:0] i_err_valid,
    input err_rpt_t [ERR_SOURCES-1:0] i_err,
    input logic i_slc_ddone_valid,
    input slc_ddone_t i_slc_ddone,

    // DVM unit boundary in ehn_top
    input logic i_dvm_alloc_valid,
    input dvm_alloc_t i_dvm_alloc,
    input logic i_dvm_rsp_valid,
    input ingress_rsp_t i_dvm_rsp,
    input logic i_dvm_rsp_ready,
    input logic i_dvm_dat_valid,
    input dat_flit_t i_dvm_dat,
    input logic i_coh_snp_valid,
    input logic i_coh_snp_ready,
    input logic i_dvm_txsnp_valid,
    input snp_flit_t i_dvm_txsnp,
    input logic i_dvm_txsnp_ready
);

  localparam int CYCLE_W = 32;
  localparam int LIVE_W = TRK_ID_W + 1;

  // Decode the flits
  line_addr_t req_line;
  line_addr_t snp_line;
  logic [NODE_ID_W-1:0] req_rnf_offset;
  logic [NODE_ID_W-1:0] snp_rnf_offset;
  logic [NODE_ID_W-1:0] rsp_rnf_offset;
  logic [NODE_ID_W-1:0] dat_rnf_offset;
  logic req_from_rnf;
  logic snp_to_rnf;
  logic txrsp_to_rnf;
  logic rxdat_from_rnf;
  rnf_idx_t req_rnf;
  rnf_idx_t snp_rnf;
  rnf_idx_t txrsp_rnf;
  rnf_idx_t rxdat_rnf;
  logic req_copy_back;
  logic req_upgrade;
  logic req_excl_store;
  logic req_write;
  logic snp_vb;
  logic snp_trk;
  logic snp_stash;
  logic snp_fwd;
  logic snp_read;
  logic mem_read;
  logic mem_write;
  logic mem_direct;
  trk_id_t snp_entry;
  trk_id_t rsp_entry;
  trk_id_t dat_entry;

  assign req_line = i_rxreq.addr[ADDR_W-1:LINE_OFF_W];
  assign snp_line = i_txsnp.addr[ADDR_W-4:LINE_OFF_W-3];
  assign req_rnf_offset = i_rxreq.src_id - i_cfg.rnf_base;
  assign snp_rnf_offset = i_txsnp.tgt_id - i_cfg.rnf_base;
  assign rsp_rnf_offset = i_txrsp.tgt_id - i_cfg.rnf_base;
  assign dat_rnf_offset = i_rxdat.src_id - i_cfg.rnf_base;
  assign req_from_rnf = req_rnf_offset < NODE_ID_W'(NUM_RNF);
  assign snp_to_rnf = snp_rnf_offset < NODE_ID_W'(NUM_RNF);
  assign txrsp_to_rnf = rsp_rnf_offset < NODE_ID_W'(NUM_RNF);
  assign rxdat_from_rnf = dat_rnf_offset < NODE_ID_W'(NUM_RNF);
  assign req_rnf = req_rnf_offset[RNF_IDX_W-1:0];
  assign snp_rnf = snp_rnf_offset[RNF_IDX_W-1:0];
  assign txrsp_rnf = rsp_rnf_offset[RNF_IDX_W-1:0];
  assign rxdat_rnf = dat_rnf_offset[RNF_IDX_W-1:0];

  assign req_copy_back = i_rxreq.opcode inside {REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL,
                                                REQ_WRITE_EVICT_FULL};
  assign req_upgrade = i_rxreq.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  assign req_excl_store = i_rxreq.excl &&
      i_rxreq.opcode inside {REQ_CLEAN_UNIQUE, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  assign req_write = i_rxreq.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL,
                                            REQ_WRITE_NO_SNP_PTL};

  // Slice TxnIDs: tracker entries below TXN_VB_BASE, victim entries above it
  assign snp_vb = i_txsnp.txn_id >= TXN_VB_BASE && i_txsnp.txn_id < TXN_MEMIF_BASE;
  assign snp_trk = i_txsnp.txn_id < TXN_VB_BASE;
  assign snp_stash = i_txsnp.opcode inside {SNP_UNIQUE_STASH, SNP_MAKE_INVALID_STASH, SNP_STASH_UNIQUE,
                                            SNP_STASH_SHARED};
  assign snp_fwd = i_txsnp.opcode inside {SNP_ONCE_FWD, SNP_CLEAN_FWD, SNP_SHARED_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                                          SNP_UNIQUE_FWD};
  assign snp_read = i_txsnp.opcode inside {SNP_ONCE, SNP_CLEAN, SNP_SHARED, SNP_NOT_SHARED_DIRTY, SNP_UNIQUE};
  assign snp_entry = i_txsnp.txn_id[TRK_ID_W-1:0];
  assign rsp_entry = i_rxrsp.txn_id[TRK_ID_W-1:0];
  assign dat_entry = i_rxdat.txn_id[TRK_ID_W-1:0];

  assign mem_read = i_txreq.opcode == REQ_READ_NO_SNP;
  assign mem_write = i_txreq.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  assign mem_direct = i_txreq.return_nid != i_node_id;

  // Count cycles
  logic [CYCLE_W-1:0] cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle_r <= '0;
    else cycle_r <= cycle_r + 1'b1;
  end

  // Track copy-backs and upgrades per RN-F
  logic [NUM_RNF-1:0] wb_valid_r;
  line_addr_t [NUM_RNF-1:0] wb_line_r;
  logic [NUM_RNF-1:0] up_valid_r;
  line_addr_t [NUM_RNF-1:0] up_line_r;
  txn_id_t [NUM_RNF-1:0] up_txn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= '0;
      up_valid_r <= '0;
    end else begin
      if (i_rxdat_valid && rxdat_from_rnf && i_rxdat.opcode == DAT_COPY_BACK_WR_DATA) begin
        wb_valid_r[rxdat_rnf] <= 1'b0;
      end
      if (i_txrsp_valid && txrsp_to_rnf && i_txrsp.opcode == RSP_RETRY_ACK) begin
        wb_valid_r[txrsp_rnf] <= 1'b0;
      end
      if (i_txrsp_valid && txrsp_to_rnf && i_txrsp.txn_id == up_txn_r[txrsp_rnf] &&
          i_txrsp.opcode inside {RSP_COMP, RSP_RETRY_ACK}) begin
        up_valid_r[txrsp_rnf] <= 1'b0;
      end
      if (i_rxreq_valid && req_from_rnf && req_copy_back) begin
        wb_valid_r[req_rnf] <= 1'b1;
        wb_line_r[req_rnf]  <= req_line;
      end
      if (i_rxreq_valid && req_from_rnf && req_upgrade) begin
        up_valid_r[req_rnf] <= 1'b1;
        up_line_r[req_rnf]  <= req_line;
        up_txn_r[req_rnf]   <= i_rxreq.txn_id;
      end
    end
  end

  // Track the latest exclusive store and the latest DMT read
  logic excl_valid_r;
  line_addr_t excl_line_r;
  node_id_t excl_src_r;
  txn_id_t excl_txn_r;
  logic dmt_valid_r;
  line_addr_t dmt_line_r;
  txn_id_t dmt_txn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      excl_valid_r <= 1'b0;
      dmt_valid_r  <= 1'b0;
    end else begin
      if (i_txrsp_valid && i_txrsp.tgt_id == excl_src_r && i_txrsp.txn_id == excl_txn_r &&
          i_txrsp.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP, RSP_RETRY_ACK}) begin
        excl_valid_r <= 1'b0;
      end
      if (i_rxreq_valid && req_excl_store) begin
        excl_valid_r <= 1'b1;
        excl_line_r  <= req_line;
        excl_src_r   <= i_rxreq.src_id;
        excl_txn_r   <= i_rxreq.txn_id;
      end
      if (i_rxrsp_valid && i_rxrsp.opcode == RSP_COMP_ACK && i_rxrsp.txn_id == dmt_txn_r) begin
        dmt_valid_r <= 1'b0;
      end
      if (i_txreq_valid && mem_read && mem_direct) begin
        dmt_valid_r <= 1'b1;
        dmt_line_r  <= i_txreq.addr[ADDR_W-1:LINE_OFF_W];
        dmt_txn_r   <= i_txreq.txn_id;
      end
    end
  end

  // Track dirty snoop data and stash snoops per tracker entry
  logic [TRK_ENTRIES-1:0] pd_valid_r;
  node_id_t [TRK_ENTRIES-1:0] pd_src_r;
  logic [TRK_ENTRIES-1:0][CYCLE_W-1:0] pd_cycle_r;
  logic [TRK_ENTRIES-1:0] stash_open_r;
  logic [TRK_ENTRIES-1:0] stash_third_r;
  node_id_t [TRK_ENTRIES-1:0] stash_tgt_r;
  snp_op_e [TRK_ENTRIES-1:0] stash_op_r;
  logic stash_answer;
  logic stash_pull;
  logic stash_third;
  snp_op_e stash_op;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_valid_r    <= '0;
      stash_open_r  <= '0;
      stash_third_r <= '0;
    end else begin
      if (i_rxdat_valid && i_rxdat.txn_id < TXN_VB_BASE && i_rxdat.resp[2] &&
          i_rxdat.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL}) begin
        pd_valid_r[dat_entry] <= 1'b1;
        pd_src_r[dat_entry]   <= i_rxdat.src_id;
        pd_cycle_r[dat_entry] <= cycle_r;
      end
      if (i_txsnp_valid && snp_trk && snp_stash) begin
        pd_valid_r[snp_entry] <= 1'b0;
        stash_open_r[snp_entry] <= 1'b1;
        stash_tgt_r[snp_entry] <= i_txsnp.tgt_id;
        stash_op_r[snp_entry] <= i_txsnp.opcode;
        stash_third_r[snp_entry] <= pd_valid_r[snp_entry] && pd_src_r[snp_entry] != i_txsnp.tgt_id &&
            cycle_r - pd_cycle_r[snp_entry] < CYCLE_W'(STASH_WINDOW);
      end
      if (stash_answer) stash_open_r[rsp_entry] <= 1'b0;
    end
  end

  assign stash_answer = i_rxrsp_valid && i_rxrsp.opcode == RSP_SNP_RESP && i_rxrsp.txn_id < TXN_VB_BASE &&
      stash_open_r[rsp_entry] && i_rxrsp.src_id == stash_tgt_r[rsp_entry];
  assign stash_pull = i_rxrsp.data_pull;
  assign stash_third = stash_third_r[rsp_entry];
  assign stash_op = stash_op_r[rsp_entry];

  // Count live tracker entries
  logic [LIVE_W-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= '0;
    else live_r <= live_r + LIVE_W'(i_alloc_valid) - LIVE_W'(i_retire_valid);
  end

  // Keep the last cycle's configuration
  cfg_t cfg_r;
  logic drain_r;
  logic fence_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r     <= 1'b0;
      fence_any_r <= 1'b0;
    end else begin
      drain_r     <= i_drain_req;
      fence_any_r <= i_fence_any;
    end
    cfg_r <= i_cfg;
  end

  // Look up the requester's group
  logic [1:0] alloc_group;
  alloc_policy_e alloc_policy;
  way_mask_t alloc_mask;

  assign alloc_group  = i_cfg.group_of[i_alloc.rn];
  assign alloc_policy = i_cfg.policy[alloc_group];
  assign alloc_mask   = i_cfg.way_mask[alloc_group];

  // Corner cases of the requirements
  c_bi_crosses_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txsnp_valid && snp_vb && snp_to_rnf && wb_valid_r[snp_rnf] && wb_line_r[snp_rnf] == snp_line);
  c_snoop_crosses_upgrade :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txsnp_valid && snp_to_rnf && up_valid_r[snp_rnf] && up_line_r[snp_rnf] == snp_line);
  c_two_excl_stores :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxreq_valid && req_excl_store && excl_valid_r && excl_line_r == req_line &&
                  excl_src_r != i_rxreq.src_id);
  c_dmt_read_write_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxreq_valid && req_write && dmt_valid_r && dmt_line_r == req_line);
  c_stash_refused_dirty_third :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stash_answer && !stash_pull && stash_third);

  // Retries and grants in each QoS class
  c_retry_class0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_RETRY_ACK && i_txrsp.pcrd_type == 3'd0);
  c_retry_class1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_RETRY_ACK && i_txrsp.pcrd_type == 3'd1);
  c_retry_class2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_RETRY_ACK && i_txrsp.pcrd_type == 3'd2);
  c_retry_class3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_RETRY_ACK && i_txrsp.pcrd_type == 3'd3);
  c_grant_class0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_PCRD_GRANT && i_txrsp.pcrd_type == 3'd0);
  c_grant_class1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_PCRD_GRANT && i_txrsp.pcrd_type == 3'd1);
  c_grant_class2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_PCRD_GRANT && i_txrsp.pcrd_type == 3'd2);
  c_grant_class3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_PCRD_GRANT && i_txrsp.pcrd_type == 3'd3);

  // Full queues
  c_tracker_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) live_r == LIVE_W'(TRK_ENTRIES));
  c_vb_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_vb_valid);

  // SLC allocation policies and way masks
  c_policy_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && alloc_policy == ALLOC_ALL);
  c_policy_victim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && alloc_policy == ALLOC_VICTIM);
  c_policy_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && alloc_policy == ALLOC_NONE);
  c_way_mask_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_alloc_valid && alloc_policy != ALLOC_NONE && $onehot(alloc_mask));

  // Fences, degraded sets and broadcast
  c_fence_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_any && !fence_any_r);
  c_fence_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_all);
  c_sf_degrade :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sf_degrade_valid);
  c_broadcast_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && i_cfg.bcast_all);

  // Stash requests with a valid target
  c_stash_req_write_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxreq_valid && i_rxreq.stash_nid_valid && i_rxreq.opcode == REQ_WRITE_UNIQUE_FULL_STASH);
  c_stash_req_write_ptl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxreq_valid && i_rxreq.stash_nid_valid && i_rxreq.opcode == REQ_WRITE_UNIQUE_PTL_STASH);
  c_stash_req_once_unique :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxreq_valid && i_rxreq.stash_nid_valid && i_rxreq.opcode == REQ_STASH_ONCE_UNIQUE);
  c_stash_req_once_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxreq_valid && i_rxreq.stash_nid_valid && i_rxreq.opcode == REQ_STASH_ONCE_SHARED);

  // Stash snoops pulled and refused
  c_stash_write_pulled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stash_answer && stash_pull && stash_op == SNP_UNIQUE_STASH);
  c_stash_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stash_answer && !stash_pull && stash_op == SNP_UNIQUE_STASH);
  c_stash_unique_pulled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stash_answer && stash_pull && stash_op == SNP_STASH_UNIQUE);
  c_stash_unique_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stash_answer && !stash_pull && stash_op == SNP_STASH_UNIQUE);
  c_stash_shared_pulled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stash_answer && stash_pull && stash_op == SNP_STASH_SHARED);
  c_stash_shared_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stash_answer && !stash_pull && stash_op == SNP_STASH_SHARED);

  // Atomic operations
  logic atomic_store;
  logic atomic_load;
  logic atomic_swap;
  logic atomic_compare;

  assign atomic_store   = i_rxreq_valid && i_rxreq.opcode == REQ_ATOMIC_STORE;
  assign atomic_load    = i_rxreq_valid && i_rxreq.opcode == REQ_ATOMIC_LOAD;
  assign atomic_swap    = i_rxreq_valid && i_rxreq.opcode == REQ_ATOMIC_SWAP;
  assign atomic_compare = i_rxreq_valid && i_rxreq.opcode == REQ_ATOMIC_COMPARE;

  c_atomic_store_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_ADD);
  c_atomic_store_clr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_CLR);
  c_atomic_store_eor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_EOR);
  c_atomic_store_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_SET);
  c_atomic_store_smax :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_SMAX);
  c_atomic_store_smin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_SMIN);
  c_atomic_store_umax :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_UMAX);
  c_atomic_store_umin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.atomic_op == ATOMIC_UMIN);
  c_atomic_load_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_ADD);
  c_atomic_load_clr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_CLR);
  c_atomic_load_eor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_EOR);
  c_atomic_load_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_SET);
  c_atomic_load_smax :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_SMAX);
  c_atomic_load_smin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_SMIN);
  c_atomic_load_umax :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_UMAX);
  c_atomic_load_umin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.atomic_op == ATOMIC_UMIN);

  // Smallest and largest size of each type: 1 and 8 bytes, 2 and 16 for AtomicCompare
  c_atomic_store_size1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.size == 3'd0);
  c_atomic_store_size8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_store && i_rxreq.size == 3'd3);
  c_atomic_load_size1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.size == 3'd0);
  c_atomic_load_size8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_load && i_rxreq.size == 3'd3);
  c_atomic_swap_size1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_swap && i_rxreq.size == 3'd0);
  c_atomic_swap_size8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_swap && i_rxreq.size == 3'd3);
  c_atomic_compare_size2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_compare && i_rxreq.size == 3'd1);
  c_atomic_compare_size16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_compare && i_rxreq.size == 3'd4);

  // Exclusive stores
  c_excl_store_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_monitor_rsp_valid && i_monitor_rsp.op == MONITOR_EXCL_STORE && i_monitor_rsp.exok);
  c_excl_store_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_monitor_rsp_valid && i_monitor_rsp.op == MONITOR_EXCL_STORE && !i_monitor_rsp.exok);

  // Direct transfers used and turned off
  c_dct_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_txsnp_valid && snp_fwd);
  c_dct_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_txsnp_valid && snp_trk && snp_read && !i_cfg.dct_en);
  c_dmt_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_txreq_valid && mem_read && mem_direct);
  c_dmt_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_txreq_valid && mem_read && !i_cfg.dmt_en);
  c_dwt_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_txreq_valid && mem_write && mem_direct);
  c_dwt_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_txreq_valid && mem_write && !i_cfg.dwt_en);

  // Watchdog expiries by what the entry awaited
  c_wdog_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[ERR_SRC_WDOG] && i_err[ERR_SRC_WDOG].info[16]);
  c_wdog_memory :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[ERR_SRC_WDOG] && i_err[ERR_SRC_WDOG].info[17]);
  c_wdog_write_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[ERR_SRC_WDOG] && i_err[ERR_SRC_WDOG].info[18]);
  c_wdog_comp_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[ERR_SRC_WDOG] && i_err[ERR_SRC_WDOG].info[19]);
  c_wdog_victim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid[ERR_SRC_VB_WDOG]);

  // Scrubber and mode changes
  c_scrub_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_slc_ddone_valid && i_slc_ddone.op == SLC_DCMD_SCRUB && |i_slc_ddone.corrected);
  c_mode_change_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req && drain_r && i_cfg != cfg_r);

  // Partial dirty lines
  c_udp_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_rxdat_valid && rxdat_from_rnf && i_rxdat.opcode == DAT_COPY_BACK_WR_DATA &&
                  i_rxdat.resp == RESP_UD_PD && i_rxdat.be != '1);
  c_snp_resp_data_ptl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_done_valid && i_snp_done.result.data_ptl);

  // DVM operations broadcast, by type
  logic dvm_part1_out;

  assign dvm_part1_out = i_txsnp_valid && i_txsnp.opcode == SNP_DVM_OP && !i_txsnp.addr[0];

  c_dvm_tlbi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_part1_out && i_txsnp.addr[3:1] == DVM_TLBI);
  c_dvm_bpi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_part1_out && i_txsnp.addr[3:1] == DVM_BPI);
  c_dvm_pici :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_part1_out && i_txsnp.addr[3:1] == DVM_PICI);
  c_dvm_vici :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_part1_out && i_txsnp.addr[3:1] == DVM_VICI);
  c_dvm_sync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_part1_out && i_txsnp.addr[3:1] == DVM_SYNC);

  // DVM errors by cause, and an illegal DVMOp in the request record
  logic dvm_err;
  logic [3:0] dvm_cause;

  assign dvm_err   = i_err_valid[ERR_SRC_DVM];
  assign dvm_cause = i_err[ERR_SRC_DVM].info[31:28];

  c_dvm_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_err && dvm_cause == 4'd1);
  c_dvm_stray_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_err && dvm_cause == 4'd2);
  c_dvm_stray_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_err && dvm_cause == 4'd3);
  c_dvm_bad_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_err && dvm_cause == 4'd4);
  c_dvm_poisoned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_err && dvm_cause == 4'd5);
  c_dvm_reserved_type :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_err && dvm_cause == 4'd6);
  c_dvm_illegal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_err_valid[ERR_SRC_REQ] && i_err[ERR_SRC_REQ].info[21:16] == REQ_DVM_OP &&
                  i_err[ERR_SRC_REQ].info[25:24] == 2'd3);

  // DVM credits
  c_dvm_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_RETRY_ACK && i_txrsp.pcrd_type == PCRD_DVM);
  c_dvm_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  i_txrsp_valid && i_txrsp.opcode == RSP_PCRD_GRANT && i_txrsp.pcrd_type == PCRD_DVM);

  // Follow each DVM slot from its DBIDResp to its Comp. Slots take their DBIDResp in allocation order, so the
  // types of allocated slots wait in a queue until then.
  localparam int DVM_SEQ_W = 4;

  logic [DVM_SLOTS-1:0][2:0] dvm_type_q_r;
  logic [DVM_SLOT_W-1:0] dvm_type_wr_r;
  logic [DVM_SLOT_W-1:0] dvm_type_rd_r;
  logic [DVM_SLOTS-1:0] dvm_live_r;
  logic [DVM_SLOTS-1:0] dvm_is_sync_r;
  logic [DVM_SLOTS-1:0] dvm_beat_r;
  logic [DVM_SLOTS-1:0] dvm_cast_r;
  logic [DVM_SLOTS-1:0][DVM_ID_W-1:0] dvm_id_r;
  logic [DVM_SLOTS-1:0][DVM_SEQ_W-1:0] dvm_seq_r;
  logic [DVM_SEQ_W-1:0] dvm_seq_next_r;
  logic dvm_dbid_out;
  logic dvm_comp_out;
  logic [DVM_SLOT_W-1:0] dvm_rsp_slot;
  logic [DVM_SLOT_W-1:0] dvm_dat_slot;
  logic [DVM_SLOT_W-1:0] dvm_snp_slot;
  logic dvm_snp_out;

  assign dvm_dbid_out = i_dvm_rsp_valid && i_dvm_rsp_ready && i_dvm_rsp.opcode == RSP_DBID_RESP;
  assign dvm_comp_out = i_dvm_rsp_valid && i_dvm_rsp_ready && i_dvm_rsp.opcode == RSP_COMP;
  assign dvm_rsp_slot = i_dvm_rsp.dbid[DVM_SLOT_W-1:0];
  assign dvm_dat_slot = i_dvm_dat.txn_id[DVM_SLOT_W-1:0];
  assign dvm_snp_slot = i_dvm_txsnp.txn_id[DVM_SLOT_W-1:0];
  assign dvm_snp_out  = i_dvm_txsnp_valid && i_dvm_txsnp_ready && i_dvm_txsnp.opcode == SNP_DVM_OP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_type_wr_r  <= '0;
      dvm_type_rd_r  <= '0;
      dvm_live_r     <= '0;
      dvm_seq_next_r <= '0;
    end else begin
      if (i_dvm_alloc_valid) begin
        dvm_type_q_r[dvm_type_wr_r] <= i_dvm_alloc.part1[2:0];
        dvm_type_wr_r <= dvm_type_wr_r + 1'b1;
      end
      if (dvm_dbid_out) begin
        dvm_type_rd_r <= dvm_type_rd_r + 1'b1;
        dvm_live_r[dvm_rsp_slot] <= 1'b1;
        dvm_is_sync_r[dvm_rsp_slot] <= dvm_type_q_r[dvm_type_rd_r] == DVM_SYNC;
        dvm_beat_r[dvm_rsp_slot] <= 1'b0;
        dvm_cast_r[dvm_rsp_slot] <= 1'b0;
        dvm_id_r[dvm_rsp_slot] <= i_dvm_rsp.dbid[DVM_ID_W-1:0];
        dvm_seq_r[dvm_rsp_slot] <= dvm_seq_next_r;
        dvm_seq_next_r <= dvm_seq_next_r + 1'b1;
      end
      if (dvm_comp_out) dvm_live_r[dvm_rsp_slot] <= 1'b0;
      if (i_dvm_dat_valid && i_dvm_dat.txn_id[DVM_ID_W-1:0] == dvm_id_r[dvm_dat_slot]) begin
        dvm_beat_r[dvm_dat_slot] <= 1'b1;
      end
      if (dvm_snp_out) dvm_cast_r[dvm_snp_slot] <= 1'b1;
    end
  end

  // A Sync with its beat in and not yet broadcast while an older slot sends its Comp
  logic dvm_sync_held;
  logic [DVM_SEQ_W-1:0] dvm_age;

  always_comb begin
    dvm_sync_held = 1'b0;
    dvm_age = '0;
    for (int s = 0; s < DVM_SLOTS; s++) begin
      dvm_age = dvm_seq_r[s] - dvm_seq_r[dvm_rsp_slot];
      if (dvm_comp_out && dvm_live_r[s] && dvm_is_sync_r[s] && dvm_beat_r[s] && !dvm_cast_r[s] &&
          dvm_age != '0 && dvm_age < DVM_SEQ_W'(DVM_SLOTS)) begin
        dvm_sync_held = 1'b1;
      end
    end
  end

  c_dvm_sync_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_sync_held);
  c_dvm_slots_live :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &dvm_live_r);

  // A DVM flit takes SNP TX while a coherent snoop waits
  c_dvm_flit_over_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dvm_snp_out && i_coh_snp_valid && !i_coh_snp_ready);

endmodule

bind ehn_top ehn_tb_cover u_tb_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_node_id          (i_node_id),
    .i_cfg              (cfg),
    .i_drain_req        (drain_req),
    .i_rxreq_valid      (i_rxreq_flitv),
    .i_rxreq            (i_rxreq_flit.f),
    .i_rxrsp_valid      (i_rxrsp_flitv),
    .i_rxrsp            (i_rxrsp_flit.f),
    .i_rxdat_valid      (i_rxdat_flitv),
    .i_rxdat            (i_rxdat_flit.f),
    .i_txreq_valid      (o_txreq_flitv),
    .i_txreq            (o_txreq_flit.f),
    .i_txrsp_valid      (o_txrsp_flitv),
    .i_txrsp            (o_txrsp_flit.f),
    .i_txsnp_valid      (o_txsnp_flitv),
    .i_txsnp            (o_txsnp_flit.f),
    .i_alloc_valid      (alloc_valid),
    .i_alloc            (alloc),
    .i_retire_valid     (retire_valid),
    .i_vb_valid         (vb_valid),
    .i_fence_any        (fence_any),
    .i_fence_all        (fence_all),
    .i_sf_degrade_valid (sf_degrade_valid),
    .i_snp_done_valid   (snp_done_valid),
    .i_snp_done         (snp_done),
    .i_monitor_rsp_valid(monitor_rsp_valid),
    .i_monitor_rsp      (monitor_rsp),
    .i_err_valid        (err_valid),
    .i_err              (err),
    .i_slc_ddone_valid  (slc_ddone_valid),
    .i_slc_ddone        (slc_ddone),
    .i_dvm_alloc_valid  (dvm_alloc_valid),
    .i_dvm_alloc        (dvm_alloc),
    .i_dvm_rsp_valid    (dvm_rsp_valid),
    .i_dvm_rsp          (dvm_rsp),
    .i_dvm_rsp_ready    (dvm_rsp_ready),
    .i_dvm_dat_valid    (rx_dvm_dat_valid),
    .i_dvm_dat          (rx_dat),
    .i_coh_snp_valid    (snoop_tx_valid),
    .i_coh_snp_ready    (snoop_tx_ready),
    .i_dvm_txsnp_valid  (tx_snp_valid),
    .i_dvm_txsnp        (tx_snp),
    .i_dvm_txsnp_ready  (tx_snp_ready)
);
