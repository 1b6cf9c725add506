// Slice types and constants

package ehn_pkg;

  // Sizes
  localparam int ADDR_W = 48;
  localparam int LINE_OFF_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFF_W;
  localparam int NODE_ID_W = 7;
  localparam int TXN_ID_W = 8;
  localparam int QOS_W = 4;
  localparam int DATA_W = 256;
  localparam int BE_W = DATA_W / 8;
  localparam int GRAN_W = 64;
  localparam int GRANS_PER_BEAT = DATA_W / GRAN_W;
  localparam int GRANS_PER_LINE = 2 * GRANS_PER_BEAT;
  localparam int BEATS_PER_LINE = 2;

  localparam int NUM_RNF = 32;
  localparam int NUM_RNI = 16;
  localparam int NUM_RN = NUM_RNF + NUM_RNI;
  localparam int RNF_IDX_W = 5;
  localparam int RN_IDX_W = 6;

  localparam int TRK_ENTRIES = 64;
  localparam int TRK_ID_W = 6;
  localparam int VB_ENTRIES = 8;
  localparam int VB_ID_W = 3;
  localparam int VB_TXN_IDS = 2 * VB_ENTRIES;
  localparam int OWNERS = TRK_ENTRIES + VB_TXN_IDS;
  localparam int OWNER_W = 7;
  localparam int DB_LINES = 64;
  localparam int DB_LINE_W = 6;
  localparam int MEM_RD_MAX = 32;
  localparam int MEM_WR_MAX = 16;
  localparam int MEM_WR_ID_W = 4;
  localparam int LINK_CREDITS = 16;
  localparam int QOS_CLASSES = 4;
  localparam int GROUPS = 4;
  localparam int MAP_REGIONS = 8;

  localparam int WAYS = 16;
  localparam int WAY_W = 4;
  localparam int TAG_BANKS = 4;
  localparam int SLC_DATA_BANKS = 4;

  // Set counts of the two shipped builds
  localparam int SLC_SETS_FULL = 2048;
  localparam int SF_SETS_FULL = 4096;
  localparam int SLC_SETS_LAYOUT = 256;
  localparam int SF_SETS_LAYOUT = 512;
  localparam int SLC_SET_W_MAX = 11;
  localparam int SF_SET_W_MAX = 12;

  // Tags are sized for the smallest build, so one entry format serves both
  localparam int SF_TAG_W = LINE_ADDR_W - 9;
  localparam int SLC_TAG_W = LINE_ADDR_W - 8;

  // Slice-owned TxnID ranges
  localparam logic [TXN_ID_W-1:0] TXN_TRK_BASE = 8'h00;
  localparam logic [TXN_ID_W-1:0] TXN_VB_BASE = 8'h40;
  localparam logic [TXN_ID_W-1:0] TXN_MEMIF_BASE = 8'h80;
  localparam logic [TXN_ID_W-1:0] TXN_DVM_BASE = 8'h50;

  // DVM slots. A slot's ID is {generation, slot}, so the unit owns 8 IDs.
  localparam int DVM_SLOTS = 4;
  localparam int DVM_SLOT_W = 2;
  localparam int DVM_ID_W = DVM_SLOT_W + 1;
  localparam int DVM_IDS = 2 ** DVM_ID_W;

  // SECDED check width of a Hsiao code over n data bits
  function automatic int secded_check_w(input int n);
    int r;
    r = 2;
    while ((2 ** (r - 1)) < (n + r)) r++;
    return r;
  endfunction

  localparam int GRAN_CHK_W = secded_check_w(GRAN_W);
  localparam int GRAN_ECC_W = GRAN_W + GRAN_CHK_W;

  // Node and transaction identifiers
  typedef logic [NODE_ID_W-1:0] node_id_t;
  typedef logic [TXN_ID_W-1:0] txn_id_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [TRK_ID_W-1:0] trk_id_t;
  typedef logic [VB_ID_W-1:0] vb_id_t;
  typedef logic [OWNER_W-1:0] owner_t;

  // Owner of a data-buffer line that no inbound message is routed to
  localparam owner_t OWNER_NONE = '1;
  typedef logic [DB_LINE_W-1:0] db_line_t;
  typedef logic [RNF_IDX_W-1:0] rnf_idx_t;
  typedef logic [RN_IDX_W-1:0] rn_idx_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [NUM_RNF-1:0] rnf_vec_t;
  typedef logic [1:0] qos_class_t;

  // Protocol-credit types: the four QoS classes, and DVM slots
  typedef logic [2:0] pcrd_type_t;
  localparam pcrd_type_t PCRD_DVM = 3'd4;

  // Request opcodes
  typedef enum logic [5:0] {
    REQ_NOP                     = 6'h00,
    REQ_READ_NO_SNP             = 6'h01,
    REQ_READ_ONCE               = 6'h02,
    REQ_READ_CLEAN              = 6'h03,
    REQ_READ_SHARED             = 6'h04,
    REQ_READ_NOT_SHARED_DIRTY   = 6'h05,
    REQ_READ_UNIQUE             = 6'h06,
    REQ_CLEAN_UNIQUE            = 6'h07,
    REQ_MAKE_UNIQUE             = 6'h08,
    REQ_EVICT                   = 6'h09,
    REQ_WRITE_BACK_FULL         = 6'h0a,
    REQ_WRITE_BACK_PTL          = 6'h0b,
    REQ_WRITE_CLEAN_FULL        = 6'h0c,
    REQ_WRITE_EVICT_FULL        = 6'h0d,
    REQ_WRITE_UNIQUE_FULL       = 6'h0e,
    REQ_WRITE_UNIQUE_PTL        = 6'h0f,
    REQ_WRITE_NO_SNP_FULL       = 6'h10,
    REQ_WRITE_NO_SNP_PTL        = 6'h11,
    REQ_CLEAN_SHARED            = 6'h12,
    REQ_CLEAN_INVALID           = 6'h13,
    REQ_MAKE_INVALID            = 6'h14,
    REQ_WRITE_UNIQUE_PTL_STASH  = 6'h15,
    REQ_WRITE_UNIQUE_FULL_STASH = 6'h16,
    REQ_STASH_ONCE_UNIQUE       = 6'h17,
    REQ_STASH_ONCE_SHARED       = 6'h18,
    REQ_ATOMIC_STORE            = 6'h19,
    REQ_ATOMIC_LOAD             = 6'h1a,
    REQ_ATOMIC_SWAP             = 6'h1b,
    REQ_ATOMIC_COMPARE          = 6'h1c,
    REQ_DVM_OP                  = 6'h1d
  } req_op_e;

  // DVM operation types, in address bits 6:4 of a DVMOp
  typedef enum logic [2:0] {
    DVM_TLBI = 3'd0,
    DVM_BPI  = 3'd1,
    DVM_PICI = 3'd2,
    DVM_VICI = 3'd3,
    DVM_SYNC = 3'd4
  } dvm_type_e;

  // DVM payload. Part 1 is address bits 47:4 of the DVMOp, so the type is its
  // bits 2:0. Part 2 is bits 43:0 of the data beat's first granule.
  localparam int DVM_TYPE_LSB = 4;
  localparam int DVM_PART_W = ADDR_W - DVM_TYPE_LSB;

  // Atomic operations (AtomicStore and AtomicLoad)
  typedef enum logic [2:0] {
    ATOMIC_ADD  = 3'd0,
    ATOMIC_CLR  = 3'd1,
    ATOMIC_EOR  = 3'd2,
    ATOMIC_SET  = 3'd3,
    ATOMIC_SMAX = 3'd4,
    ATOMIC_SMIN = 3'd5,
    ATOMIC_UMAX = 3'd6,
    ATOMIC_UMIN = 3'd7
  } atomic_op_e;

  // Response opcodes
  typedef enum logic [3:0] {
    RSP_NOP            = 4'h0,
    RSP_COMP_ACK       = 4'h1,
    RSP_COMP           = 4'h2,
    RSP_COMP_DBID_RESP = 4'h3,
    RSP_DBID_RESP      = 4'h4,
    RSP_RETRY_ACK      = 4'h5,
    RSP_PCRD_GRANT     = 4'h6,
    RSP_READ_RECEIPT   = 4'h7,
    RSP_SNP_RESP       = 4'h8,
    RSP_SNP_RESP_FWDED = 4'h9,
    RSP_STASH_DONE     = 4'ha
  } rsp_op_e;

  // Snoop opcodes
  typedef enum logic [4:0] {
    SNP_NOP                  = 5'h00,
    SNP_ONCE                 = 5'h01,
    SNP_CLEAN                = 5'h02,
    SNP_SHARED               = 5'h03,
    SNP_NOT_SHARED_DIRTY     = 5'h04,
    SNP_UNIQUE               = 5'h05,
    SNP_CLEAN_SHARED         = 5'h06,
    SNP_CLEAN_INVALID        = 5'h07,
    SNP_MAKE_INVALID         = 5'h08,
    SNP_ONCE_FWD             = 5'h09,
    SNP_CLEAN_FWD            = 5'h0a,
    SNP_SHARED_FWD           = 5'h0b,
    SNP_NOT_SHARED_DIRTY_FWD = 5'h0c,
    SNP_UNIQUE_FWD           = 5'h0d,
    SNP_UNIQUE_STASH         = 5'h0e,
    SNP_MAKE_INVALID_STASH   = 5'h0f,
    SNP_STASH_UNIQUE         = 5'h10,
    SNP_STASH_SHARED         = 5'h11,
    SNP_DVM_OP               = 5'h12
  } snp_op_e;

  // Data opcodes
  typedef enum logic [3:0] {
    DAT_NOP                   = 4'h0,
    DAT_COMP_DATA             = 4'h1,
    DAT_SNP_RESP_DATA         = 4'h2,
    DAT_SNP_RESP_DATA_PTL     = 4'h3,
    DAT_SNP_RESP_DATA_FWDED   = 4'h4,
    DAT_COPY_BACK_WR_DATA     = 4'h5,
    DAT_NON_COPY_BACK_WR_DATA = 4'h6
  } dat_op_e;

  // Resp field: bit 2 is PassDirty, bits 1:0 the state
  typedef logic [2:0] resp_t;
  localparam resp_t RESP_I = 3'b000;
  localparam resp_t RESP_SC = 3'b001;
  localparam resp_t RESP_UC = 3'b010;
  localparam resp_t RESP_SD = 3'b011;
  localparam resp_t RESP_I_PD = 3'b100;
  localparam resp_t RESP_SC_PD = 3'b101;
  localparam resp_t RESP_UD_PD = 3'b110;
  localparam resp_t RESP_SD_PD = 3'b111;

  typedef enum logic [1:0] {
    RESP_ERR_OK    = 2'b00,
    RESP_ERR_EXOK  = 2'b01,
    RESP_ERR_DERR  = 2'b10,
    RESP_ERR_NDERR = 2'b11
  } resp_err_e;

  // Requester cache line states (testbench and specification)
  typedef enum logic [2:0] {
    LS_I   = 3'd0,
    LS_SC  = 3'd1,
    LS_SD  = 3'd2,
    LS_UC  = 3'd3,
    LS_UCE = 3'd4,
    LS_UD  = 3'd5,
    LS_UDP = 3'd6
  } line_state_e;

  // Flits. Data sits in the low 256 bits of the DAT payload so that parity
  // chunks 0 to 3 cover exactly one granule each.
  typedef struct packed {
    logic [QOS_W-1:0] qos;
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    node_id_t return_nid;
    txn_id_t return_txn_id;
    node_id_t stash_nid;
    logic stash_nid_valid;
    req_op_e opcode;
    logic [2:0] size;
    addr_t addr;
    logic allow_retry;
    pcrd_type_t pcrd_type;
    logic excl;
    logic [4:0] lpid;
    logic exp_comp_ack;
    atomic_op_e atomic_op;
  } req_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0] qos;
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    rsp_op_e opcode;
    resp_err_e resp_err;
    resp_t resp;
    resp_t fwd_state;
    logic data_pull;
    txn_id_t dbid;
    pcrd_type_t pcrd_type;
  } rsp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0] qos;
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    node_id_t fwd_nid;
    txn_id_t fwd_txn_id;
    snp_op_e opcode;
    logic [ADDR_W-4:0] addr;
    logic ret_to_src;
    logic do_not_go_to_sd;
  } snp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0] qos;
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    node_id_t home_nid;
    dat_op_e opcode;
    resp_err_e resp_err;
    resp_t resp;
    txn_id_t dbid;
    logic data_id;
    logic [GRANS_PER_BEAT-1:0] poison;
    logic [BE_W-1:0] be;
    logic [DATA_W-1:0] data;
  } dat_flit_t;

  localparam int REQ_FLIT_W = $bits(req_flit_t);
  localparam int RSP_FLIT_W = $bits(rsp_flit_t);
  localparam int SNP_FLIT_W = $bits(snp_flit_t);
  localparam int DAT_FLIT_W = $bits(dat_flit_t);
  localparam int REQ_PAR_W = (REQ_FLIT_W + 63) / 64;
  localparam int RSP_PAR_W = (RSP_FLIT_W + 63) / 64;
  localparam int SNP_PAR_W = (SNP_FLIT_W + 63) / 64;
  localparam int DAT_PAR_W = (DAT_FLIT_W + 63) / 64;

  // Flits on the wire: even parity per 64 payload bits, chunk 0 at bit 0
  typedef struct packed {
    logic [REQ_PAR_W-1:0] par;
    req_flit_t f;
  } req_wire_t;

  typedef struct packed {
    logic [RSP_PAR_W-1:0] par;
    rsp_flit_t f;
  } rsp_wire_t;

  typedef struct packed {
    logic [SNP_PAR_W-1:0] par;
    snp_flit_t f;
  } snp_wire_t;

  typedef struct packed {
    logic [DAT_PAR_W-1:0] par;
    dat_flit_t f;
  } dat_wire_t;

  localparam int REQ_WIRE_W = $bits(req_wire_t);
  localparam int RSP_WIRE_W = $bits(rsp_wire_t);
  localparam int SNP_WIRE_W = $bits(snp_wire_t);
  localparam int DAT_WIRE_W = $bits(dat_wire_t);

  // Snoop-filter entry. Presence lists every holder, owner included.
  typedef enum logic [1:0] {
    SF_INVALID = 2'd0,
    SF_SHARED  = 2'd1,
    SF_UNIQUE  = 2'd2,
    SF_OWNED   = 2'd3
  } sf_state_e;

  typedef struct packed {
    sf_state_e state;
    logic [SF_TAG_W-1:0] tag;
    rnf_vec_t presence;
    rnf_idx_t owner;
  } sf_entry_t;

  localparam int SF_ENTRY_W = $bits(sf_entry_t);
  localparam int SF_CHK_W = secded_check_w(SF_ENTRY_W);
  localparam int SF_WAY_W = SF_ENTRY_W + SF_CHK_W;
  localparam int SF_ROW_W = WAYS * SF_WAY_W;

  // SLC tag entry
  typedef struct packed {
    logic valid;
    logic dirty;
    logic [GRANS_PER_LINE-1:0] poison;
    logic [SLC_TAG_W-1:0] tag;
  } slc_tag_entry_t;

  localparam int SLC_TAG_ENTRY_W = $bits(slc_tag_entry_t);
  localparam int SLC_TAG_CHK_W = secded_check_w(SLC_TAG_ENTRY_W);
  localparam int SLC_TAG_WAY_W = SLC_TAG_ENTRY_W + SLC_TAG_CHK_W;
  localparam int SLC_TAG_ROW_W = WAYS * SLC_TAG_WAY_W;

  // pLRU entry: 15-bit tree
  localparam int PLRU_W = WAYS - 1;
  localparam int PLRU_CHK_W = secded_check_w(PLRU_W);
  localparam int PLRU_ROW_W = PLRU_W + PLRU_CHK_W;

  // SLC data row: one line as 8 granules of (72,64)
  localparam int SLC_DATA_ROW_W = GRANS_PER_LINE * GRAN_ECC_W;

  // Data-buffer row: one beat as 4 granules of (72,64), then byte enables
  // and poison under their own check bits
  typedef struct packed {
    logic [GRANS_PER_BEAT-1:0] poison;
    logic [BE_W-1:0] be;
  } db_meta_t;

  localparam int DB_META_W = $bits(db_meta_t);
  localparam int DB_META_CHK_W = secded_check_w(DB_META_W);
  localparam int DB_ROW_W = GRANS_PER_BEAT * GRAN_ECC_W + DB_META_W + DB_META_CHK_W;

  // Tag-pipe pass kinds, in arbitration order
  typedef enum logic [2:0] {
    PASS_INIT    = 3'd0,
    PASS_RESULT  = 3'd1,
    PASS_VICTIM  = 3'd2,
    PASS_MAINT   = 3'd3,
    PASS_REPLAY  = 3'd4,
    PASS_REQUEST = 3'd5
  } pass_kind_e;

  // Request error causes decided at ingress
  typedef enum logic [1:0] {
    REQ_ERR_NONE     = 2'd0,
    REQ_ERR_UNMAPPED = 2'd1,
    REQ_ERR_MISROUTE = 2'd2,
    REQ_ERR_ILLEGAL  = 2'd3
  } req_err_e;

  // Ingress to tracker: one decoded request
  typedef struct packed {
    req_op_e opcode;
    addr_t addr;
    node_id_t src_id;
    txn_id_t txn_id;
    rn_idx_t rn;
    logic is_rnf;
    qos_class_t qos_class;
    logic [QOS_W-1:0] qos;
    logic [2:0] size;
    logic exp_comp_ack;
    logic excl;
    logic [4:0] lpid;
    atomic_op_e atomic_op;
    node_id_t return_nid;
    txn_id_t return_txn_id;
    node_id_t stash_nid;
    logic stash_nid_valid;
    logic with_credit;
    req_err_e err;
  } trk_alloc_t;

  // Ingress to tracker: RetryAck or PCrdGrant, or the DVM unit's DBIDResp or Comp, to send on RSP
  typedef struct packed {
    rsp_op_e opcode;
    node_id_t tgt_id;
    txn_id_t txn_id;
    pcrd_type_t pcrd_type;
    txn_id_t dbid;
    resp_err_e resp_err;
  } ingress_rsp_t;

  // Ingress to the DVM unit: one legal DVMOp, given a slot
  typedef struct packed {
    node_id_t src_id;
    txn_id_t txn_id;
    rn_idx_t rn;
    logic is_rnf;
    logic [QOS_W-1:0] qos;
    logic [DVM_PART_W-1:0] part1;
  } dvm_alloc_t;

  // Merged outcome of one snoop gather
  typedef struct packed {
    rnf_vec_t kept;
    logic sd_kept;
    rnf_idx_t sd_owner;
    logic got_data;
    logic data_pd;
    resp_t data_resp;
    rnf_idx_t data_src;
    resp_err_e resp_err;
    logic fwded;  // SnpRespFwded: the owner sent the data to the requester
    resp_t fwd_state;
    logic data_ptl;  // SnpRespDataPtl: the data holds only the bytes it enables
    logic data_pull;  // the stash target asked for the line
  } snp_result_t;

  // Result of an inbound write-data message
  typedef struct packed {
    resp_t resp;
    resp_err_e resp_err;
  } wdata_result_t;

  // Flow context: written by the tag pipe in an outcome, stored by the
  // tracker and returned with the entry's next pass. The tracker never reads it.
  typedef enum logic [1:0] {
    CTX_FIRST       = 2'd0,
    CTX_SNOOP       = 2'd1,
    CTX_WDATA       = 2'd2,
    CTX_SNOOP_WDATA = 2'd3
  } ctx_phase_e;

  // The newest field leads, so the bit positions of the older ones stay put
  typedef struct packed {
    logic       completed;    // partial snoop data has been completed from the SLC or memory
    logic       stash;        // the stash snoop went out, and the pass carries its answer
    logic       stash_read;   // a data pull must read the line again from the SLC or memory
    logic       stash_fill;   // memory data read for a stash fallback, allocated as clean
    logic       stash_offer;  // the line is read for a StashOnce, and the next pass offers it
    resp_t      stash_resp;   // state granted to the stash target on a data pull
    logic       fill;         // the pass writes the memory data into the SLC, then sends CompData
    logic [1:0] fill_state;   // granted state of the CompData after a fill
    logic       untrusted;    // SF entry not trusted when the flow started
    logic       mem_rd;       // memory read sent together with the snoop
    logic       snp_all;      // the snoop went to every possible holder
    logic       listed;       // copy-back data may be written to memory
    logic       dwt;          // the memory write went to memory directly, data from the requester
    logic       exok;         // exclusive store passed, EXOK on the completion
    logic       drop;         // failed exclusive store, write data dropped
    logic       fwd;          // a forwarding snoop was sent
    ctx_phase_e phase;
  } flow_ctx_t;

  // Tracker to tag pipe: one pass
  typedef struct packed {
    pass_kind_e kind;
    trk_id_t trk;
    req_op_e opcode;
    line_addr_t addr;
    rn_idx_t rn;
    logic is_rnf;
    qos_class_t qos_class;
    logic exp_comp_ack;
    flow_ctx_t ctx;
    logic has_line;
    db_line_t line;
    logic snp_valid;
    snp_result_t snp;
    logic wdata_valid;
    wdata_result_t wdata;
    logic [3:0] lacked;
    logic monitor_done;  // exclusive store decided by the monitor
    logic exok;
    logic alu_done;  // atomic computed in the data buffer
    logic alu_derr;
    logic alu_malformed;
    node_id_t src_id;  // requester, for the forwarded and direct fields
    txn_id_t txn_id;
    logic excl;
    logic lpid;  // LPID[0], the low bit of the monitor slot
    logic [2:0] size;
    logic [LINE_OFF_W-1:0] offset;
    atomic_op_e atomic_op;
    logic has_operand;
    db_line_t operand_line;
    node_id_t stash_nid;
    logic stash_nid_valid;
  } pass_req_t;

  // Resources a pass may lack
  localparam int LACK_VB = 0;
  localparam int LACK_DB = 1;
  localparam int LACK_MEMRD = 2;
  localparam int LACK_MEMWR = 3;

  // Tag pipe to tracker, at S6: what the pass decided for its entry
  typedef struct packed {
    pass_kind_e kind;
    trk_id_t trk;
    logic vb_wait;
    vb_id_t vb_idx;
    logic replay;
    logic [3:0] lack;
    logic exp_snoop;
    logic exp_mem;
    logic exp_wdata;
    logic send_dbid;
    rsp_op_e dbid_op;
    logic then_result;
    logic then_compdata;
    logic then_comp;
    resp_t resp;
    resp_err_e resp_err;
    logic has_line;
    db_line_t line;
    logic line_handed;
    flow_ctx_t ctx;
    logic sf_lock;
    way_t sf_way;
    logic slc_lock;
    way_t slc_way;
    logic exp_slc;  // wait for the SLC data access of this pass
    logic direct;  // DMT read or DCT snoop sent: the slice sends no completion
    logic dwt;  // DWT write sent: no DBIDResp, Comp after memory's Comp
    logic exp_monitor;  // replay once the monitor has decided the exclusive store
    logic exp_alu;  // wait for the atomic's data-buffer compute
    logic has_operand;
    db_line_t operand_line;  // atomic operand line, written by NonCopyBackWrData
    logic comp_now;  // Comp to the requester at once, the flow goes on
    logic to_stash;  // the CompData goes to the stash target, whose CompAck is awaited
  } pass_out_t;

  // Snoop command (tag pipe or victim buffer to snoop engine)
  typedef struct packed {
    owner_t owner;
    line_addr_t addr;
    snp_op_e opcode;
    rnf_vec_t targets;
    logic ret_valid;
    logic ret_all;
    rnf_idx_t ret_rn;
    node_id_t fwd_nid;
    txn_id_t fwd_txn_id;
    logic do_not_go_to_sd;
  } snp_cmd_t;

  // Snoop engine: gather complete for one owner
  typedef struct packed {
    owner_t owner;
    snp_result_t result;
  } snp_done_t;

  // Memory command (tag pipe to memif)
  typedef struct packed {
    logic write;
    logic full;
    logic data_pending;  // write data still arriving from an SLC victim read
    trk_id_t trk;
    line_addr_t addr;
    db_line_t line;
    logic direct;  // DMT read or DWT write for the entry's requester
    node_id_t return_nid;
    txn_id_t return_txn_id;
  } mem_cmd_t;

  // Victim entry moved out of the SF (tag pipe to snoop filter)
  typedef struct packed {
    line_addr_t addr;
    rnf_vec_t   presence;
    rnf_idx_t   owner;
    sf_state_e  state;
    db_line_t   line;
  } vb_alloc_t;

  // Victim pass request (snoop filter to tag pipe)
  typedef struct packed {
    vb_id_t vb;
    line_addr_t addr;
    logic got_data;
    logic data_pd;
    db_line_t line;
    rnf_idx_t owner;  // cache that held the line, for the SLC allocation policy
    logic data_ptl;  // SnpRespDataPtl: the line holds only the bytes it enables
  } vb_pass_t;

  // Exclusive monitor: one slot per logical processor, {RN-F index, LPID[0]}
  localparam int MONITOR_SLOTS = 2 * NUM_RNF;
  localparam int MONITOR_SLOT_W = RNF_IDX_W + 1;
  localparam int MONITOR_LATENCY = 3;
  localparam int ALU_LATENCY = 5;

  typedef logic [MONITOR_SLOT_W-1:0] monitor_slot_t;

  // UNIQUE_GRANT empties every slot holding the line except the requester's own
  typedef enum logic [1:0] {
    MONITOR_EXCL_READ    = 2'd0,
    MONITOR_EXCL_STORE   = 2'd1,
    MONITOR_CLEAR        = 2'd2,
    MONITOR_UNIQUE_GRANT = 2'd3
  } monitor_op_e;

  typedef struct packed {
    monitor_op_e op;
    monitor_slot_t slot;
    line_addr_t addr;
    trk_id_t trk;
    logic grant;  // with EXCL_READ: the read grants UC or UD, so every other slot is emptied
  } monitor_req_t;

  typedef struct packed {
    monitor_op_e op;
    trk_id_t trk;
    logic exok;
  } monitor_rsp_t;

  // Near-data ALU: one beat of the old line and the request's data beat
  typedef struct packed {
    trk_id_t trk;
    req_op_e opcode;
    atomic_op_e op;
    logic [2:0] size;
    logic [4:0] offset;
    logic [DATA_W-1:0] old_data;
    logic [GRANS_PER_BEAT-1:0] old_poison;
    logic [DATA_W-1:0] data;
    logic [BE_W-1:0] be;
    logic [GRANS_PER_BEAT-1:0] poison;
  } alu_req_t;

  typedef struct packed {
    trk_id_t trk;
    logic [DATA_W-1:0] data;
    logic [GRANS_PER_BEAT-1:0] poison;
    logic [BE_W-1:0] written;
    logic [DATA_W-1:0] ret_data;
    logic [GRANS_PER_BEAT-1:0] ret_poison;
    logic compare_equal;
    logic derr;
    logic malformed;
  } alu_rsp_t;

  // Atomic compute on two data-buffer lines (tag pipe to data buffer). The old
  // beat is read from the line, the operand beat from the operand line. The new
  // beat is written back to the line, the old value to the operand line.
  typedef struct packed {
    trk_id_t trk;
    req_op_e opcode;
    atomic_op_e op;
    logic [2:0] size;
    logic [5:0] offset;
    db_line_t line;
    db_line_t operand_line;
    logic old_poisoned;  // memory data read in a fenced SLC set, taken as poisoned whole
  } alu_cmd_t;

  typedef struct packed {
    trk_id_t trk;
    logic derr;
    logic malformed;
  } alu_done_t;

  // Outbound data send (tracker or memif to data buffer)
  typedef struct packed {
    owner_t tag;
    db_line_t line;
    logic zero;
    logic release_line;
    node_id_t tgt_id;
    txn_id_t txn_id;
    dat_op_e opcode;
    resp_t resp;
    resp_err_e resp_err;
    txn_id_t dbid;
    logic use_line_be;
  } db_send_t;

  // Inbound data event, one per beat written (data buffer to every unit)
  typedef struct packed {
    owner_t owner;
    dat_op_e opcode;
    resp_t resp;
    resp_err_e resp_err;
    logic data_id;
    logic last;
    logic sunk;
    node_id_t src_id;
  } db_evt_t;

  // SLC lookup interface (tag pipe to SLC)
  typedef struct packed {logic [SLC_SET_W_MAX-1:0] set;} slc_rd_t;

  typedef struct packed {
    logic [SLC_SET_W_MAX-1:0]  set;
    slc_tag_entry_t [WAYS-1:0] row;
  } slc_wr_t;

  // SLC data command (tag pipe to SLC). READ copies a line into a data-buffer
  // line, WRITE merges a data-buffer line into the SLC line by its byte
  // enables, SCRUB reads, corrects and rewrites, VICTIM reads a line for a
  // memory write-back whose memif slot waits for it.
  typedef enum logic [1:0] {
    SLC_DCMD_READ   = 2'd0,
    SLC_DCMD_WRITE  = 2'd1,
    SLC_DCMD_SCRUB  = 2'd2,
    SLC_DCMD_VICTIM = 2'd3
  } slc_dcmd_op_e;

  typedef struct packed {
    slc_dcmd_op_e op;
    trk_id_t trk;
    logic trk_valid;
    logic [SLC_SET_W_MAX-1:0] set;
    way_t way;
    line_addr_t addr;
    db_line_t line;
    logic [GRANS_PER_LINE-1:0] poison;  // the way's poison bits as the pass read them
  } slc_dcmd_t;

  // SLC data access finished (SLC to tracker, tag pipe and memif)
  typedef struct packed {
    slc_dcmd_op_e op;
    trk_id_t trk;
    logic trk_valid;
    logic [SLC_SET_W_MAX-1:0] set;
    way_t way;
    line_addr_t addr;
    db_line_t line;
    logic [GRANS_PER_LINE-1:0] bad;
    logic [GRANS_PER_LINE-1:0] corrected;
  } slc_ddone_t;

  // Line written by the SLC into a data-buffer line, granules in ECC form
  typedef struct packed {
    logic [GRANS_PER_LINE-1:0] poison;
    logic [GRANS_PER_LINE-1:0][GRAN_ECC_W-1:0] gran;
  } slc_db_wdata_t;

  // Data-buffer line read by the SLC, checked and corrected, bad granules poisoned
  typedef struct packed {
    logic [GRANS_PER_LINE-1:0] poison;
    logic [BEATS_PER_LINE*BE_W-1:0] be;
    logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] data;
  } slc_db_rdata_t;

  // Maintenance pass request (SLC to tag pipe). POISON adds the bad granules to the
  // line's poison bits, POISON_SET replaces them after a write. CONTAIN comes from the
  // tracker for a line whose snoop was unanswered at expiry.
  typedef enum logic [2:0] {
    MAINT_POISON     = 3'd0,
    MAINT_SCRUB      = 3'd1,
    MAINT_TAG_FIX    = 3'd2,
    MAINT_POISON_SET = 3'd3,
    MAINT_CONTAIN    = 3'd4
  } maint_kind_e;

  typedef struct packed {
    maint_kind_e kind;
    logic [SLC_SET_W_MAX-1:0] set;
    way_t way;
    line_addr_t addr;
    logic [GRANS_PER_LINE-1:0] bad;
  } slc_maint_t;

  // Error reports to the register block
  typedef enum logic [3:0] {
    ERR_SRC_LINK     = 4'd0,
    ERR_SRC_REQ      = 4'd1,
    ERR_SRC_WDOG     = 4'd2,
    ERR_SRC_SF       = 4'd3,
    ERR_SRC_SLC_TAG  = 4'd4,
    ERR_SRC_SLC_DATA = 4'd5,
    ERR_SRC_DB       = 4'd6,
    ERR_SRC_PLRU     = 4'd7,
    ERR_SRC_MEM      = 4'd8,
    ERR_SRC_PROTO    = 4'd9,
    ERR_SRC_VB_WDOG  = 4'd10,
    ERR_SRC_DVM      = 4'd11
  } err_src_e;

  localparam int ERR_SOURCES = 12;

  typedef enum logic [1:0] {
    ERR_SEV_CORRECTED = 2'd0,
    ERR_SEV_UNCORR    = 2'd1,
    ERR_SEV_FATAL     = 2'd2
  } err_sev_e;

  typedef struct packed {
    err_sev_e sev;
    addr_t addr;
    logic [31:0] info;
  } err_rpt_t;

  // Corrected-error counter sources
  typedef enum logic [2:0] {
    CE_SF       = 3'd0,
    CE_SLC_TAG  = 3'd1,
    CE_SLC_DATA = 3'd2,
    CE_DB       = 3'd3,
    CE_PLRU     = 3'd4
  } ce_src_e;

  localparam int CE_SOURCES = 5;

  // Address-map region: naturally aligned power-of-two window
  typedef struct packed {
    logic valid;
    addr_t base;
    addr_t mask;
    node_id_t mem_nid;
  } map_region_t;

  typedef enum logic [1:0] {
    ALLOC_ALL    = 2'd0,
    ALLOC_VICTIM = 2'd1,
    ALLOC_NONE   = 2'd2
  } alloc_policy_e;

  // Configuration from the register block to every unit
  typedef struct packed {
    map_region_t [MAP_REGIONS-1:0] region;
    node_id_t rnf_base;
    node_id_t rni_base;
    logic hash_check_en;
    logic [QOS_CLASSES-1:0][TRK_ID_W:0] floor;
    alloc_policy_e [GROUPS-1:0] policy;
    way_mask_t [GROUPS-1:0] way_mask;
    logic [NUM_RN-1:0][1:0] group_of;
    logic dct_en;
    logic dmt_en;
    logic dwt_en;
    rnf_vec_t stash_en;
    logic bcast_all;
    logic [11:0] wdog_limit;
    logic poison_mode_err;
    logic scrub_en;
    logic [15:0] scrub_interval;
    logic dvm_en;
    rnf_vec_t dvm_rnf_mask;
    logic [NUM_RNI-1:0] dvm_rnd_mask;
  } cfg_t;

  // Map lookup: first matching valid region. Only the regions of the
  // configuration are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic map_hit(input cfg_t cfg, input addr_t addr, output node_id_t nid);
    logic hit;
    hit = 1'b0;
    nid = '0;
    for (int i = MAP_REGIONS - 1; i >= 0; i--) begin
      if (cfg.region[i].valid && ((addr & cfg.region[i].mask) == (cfg.region[i].base & cfg.region[i].mask))) begin
        hit = 1'b1;
        nid = cfg.region[i].mem_nid;
      end
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slice hash: XOR of the line address folded to 4 bits
  function automatic logic [3:0] slice_hash(input addr_t addr);
    logic [ 3:0] h;
    logic [47:0] a;
    a = addr;
    h = '0;
    for (int i = LINE_OFF_W; i < ADDR_W; i += 4) begin
      h ^= 4'(a >> i);
    end
    return h;
  endfunction

  // Even parity per 64-bit chunk of a flit payload
  function automatic logic [7:0] chunk_parity(input logic [511:0] payload, input int width);
    logic [7:0] p;
    p = '0;
    for (int c = 0; c < 8; c++) begin
      for (int b = 0; b < 64; b++) begin
        if (c * 64 + b < width) p[c] ^= payload[c*64+b];
      end
    end
    return p;
  endfunction

  // Opcode classes
  function automatic logic is_read(input req_op_e op);
    return op inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_SHARED,
                      REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE};
  endfunction

  function automatic logic is_copy_back(input req_op_e op);
    return op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL, REQ_WRITE_CLEAN_FULL,
                      REQ_WRITE_EVICT_FULL};
  endfunction

  function automatic logic is_write_unique(input req_op_e op);
    return op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_FULL,
                      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL_STASH,
                      REQ_WRITE_UNIQUE_FULL_STASH};
  endfunction

  function automatic logic is_atomic(input req_op_e op);
    return op inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  endfunction

  function automatic logic is_stash_write(input req_op_e op);
    return op inside {REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_UNIQUE_FULL_STASH};
  endfunction

  function automatic logic is_stash_once(input req_op_e op);
    return op inside {REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
  endfunction


  function automatic logic has_wdata(input req_op_e op);
    return is_copy_back(op) || is_write_unique(op) || is_atomic(op);
  endfunction

  function automatic logic has_rdata(input req_op_e op);
    return is_read(op) || (is_atomic(op) && (op != REQ_ATOMIC_STORE));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t line_of(input addr_t addr);
    return addr[ADDR_W-1:LINE_OFF_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Line facts that the tag-pipe decision table reads
  typedef struct packed {
    logic      first;           // request pass
    logic      blind;           // the snoop filter is not trusted for the line
    logic      has_owner;
    logic      listed;          // the requester is in the presence vector
    rnf_vec_t  others;          // listed holders other than the requester
    rnf_vec_t  after;           // holders left after the last snoop
    logic      alone;           // no other holder is left
    logic      snoop_owner;
    logic      snoop_holders;
    rnf_vec_t  owner_targets;
    rnf_vec_t  holder_targets;
    sf_entry_t sole;            // the requester as the unique owner
    sf_entry_t rebuilt;         // entry rebuilt from the snoop answers
    logic      fwd_ok;
    logic      fwded;           // the owner forwarded the data
    sf_entry_t fwd_entry;
    logic      excl_ask;
    logic      excl_fail;
    logic      excl_pass;
    logic      unique_grant;
    logic      dwt;
    logic      data_dirty;
    logic      data_invalid;
    logic      upgrade;
    logic      cleaning;
    logic      partial;         // the snoop data is SnpRespDataPtl
    logic      complete_now;    // partial snoop data is completed in this pass
    logic      write_home;      // it is completed by writing it home and reading the line back
    logic      line_data;       // the data-buffer line holds the whole snooped line
    logic      clean_read;      // a ReadClean whose partial data went home
  } decide_facts_t;

endpackage
