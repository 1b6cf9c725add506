// Registers, error records and interrupt

module ehn_ras_csr
  import ehn_pkg::*;
#(
    localparam int APB_AW = 12,
    localparam int IDLE_UNITS = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output cfg_t o_cfg,
    output logic o_drain_req,
    output logic o_degrade_clear,
    output logic o_fence_clear,
    input logic i_fence_any,
    input logic i_fence_all,
    output logic o_absorb_clear,
    output logic o_vb_absorb_clear,
    input logic [VB_TXN_IDS-1:0] i_vb_absorbed,
    input line_addr_t [VB_TXN_IDS-1:0] i_vb_absorb_addr,
    input logic i_init_done,
    input logic [IDLE_UNITS-1:0] i_idle,
    input logic [ERR_SOURCES-1:0] i_err_valid,
    input err_rpt_t [ERR_SOURCES-1:0] i_err,
    input logic [CE_SOURCES-1:0] i_ce,
    output logic o_err_irq
);

  // Register offsets
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_DEGRADE_CLEAR = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_RNF_BASE = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_RNI_BASE = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_HASH_CTRL = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_DIRECT_CTRL = 12'h01C;
  localparam logic [APB_AW-1:0] ADDR_STASH_EN = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_WDOG_LIMIT = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_SCRUB_INTERVAL = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_FENCE_CLEAR = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_CLASS_FLOOR = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_GROUP_POLICY = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_ABSORB_CLEAR = 12'h038;
  localparam logic [APB_AW-1:0] ADDR_VB_ABSORBED = 12'h03C;
  localparam logic [APB_AW-1:0] ADDR_WAY_MASK = 12'h040;
  localparam logic [APB_AW-1:0] ADDR_GROUP_MAP = 12'h050;
  localparam logic [APB_AW-1:0] ADDR_DVM_CTRL = 12'h060;
  localparam logic [APB_AW-1:0] ADDR_DVM_RNF_MASK = 12'h064;
  localparam logic [APB_AW-1:0] ADDR_DVM_RND_MASK = 12'h068;
  localparam logic [APB_AW-1:0] ADDR_VB_ABSORB_ADDR = 12'h080;
  localparam logic [APB_AW-1:0] ADDR_REGION = 12'h100;
  localparam logic [APB_AW-1:0] ADDR_ERR = 12'h200;
  localparam logic [APB_AW-1:0] ADDR_CE_COUNT = 12'h300;
  localparam logic [APB_AW-1:0] ADDR_IRQ_ENABLE = 12'h380;
  localparam logic [APB_AW-1:0] ADDR_IRQ_STATUS = 12'h384;

  // Register contents
  localparam logic [31:0] ID_VALUE = 32'h4548_4E01;
  localparam int MAP_WORDS = NUM_RN / 16;
  localparam int REGION_SIZE_MIN = 12;
  localparam int REGION_SIZE_MAX = 47;
  localparam int BASE_LSB = REGION_SIZE_MIN;
  localparam int OVF_W = 8;
  localparam int CE_W = 16;
  localparam int CTRL_DRAIN = 0;
  localparam int CTRL_BCAST_ALL = 1;
  localparam int CTRL_POISON_ERR = 2;
  localparam int CTRL_SCRUB_EN = 3;
  localparam int GROUP_MAP_W = 2;
  localparam int ABSORB_TRACKER = 0;
  localparam int ABSORB_VICTIM = 1;

  typedef logic [5:0] region_size_t;

  // APB access
  logic ready_r;
  logic read_wait_r;
  logic [31:0] rdata_r;
  logic [31:0] rdata;
  logic [APB_AW-1:0] addr_r;
  logic [31:0] wdata_r;
  logic [3:0] strb_r;
  logic mode_sel_r;
  region_size_t write_size_r;
  logic access;
  logic write;
  logic [31:0] wmask;
  logic drained;
  logic mode_addr;
  logic mode_refused;
  logic wr_ok;
  logic [3:0] word_lo;
  logic [3:0] word_hi;
  logic [1:0] map_word;
  // The low bits of a base are always zero
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] base_lo_wr;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0] region_idx;
  logic [2:0] wr_region;
  logic [3:0] err_idx;

  // Control and mode registers
  logic drain_r;
  logic bcast_all_r;
  logic poison_err_r;
  logic scrub_en_r;
  logic degrade_clear_r;
  logic fence_clear_r;
  logic absorb_clear_r;
  logic vb_absorb_clear_r;
  node_id_t rnf_base_r;
  node_id_t rni_base_r;
  logic hash_check_en_r;
  logic dct_en_r;
  logic dmt_en_r;
  logic dwt_en_r;
  rnf_vec_t stash_en_r;
  logic [11:0] wdog_limit_r;
  logic [15:0] scrub_interval_r;
  logic [QOS_CLASSES-1:0][TRK_ID_W:0] floor_r;
  alloc_policy_e [GROUPS-1:0] policy_r;
  way_mask_t [GROUPS-1:0] way_mask_r;
  logic [NUM_RN-1:0][GROUP_MAP_W-1:0] group_of_r;
  logic dvm_en_r;
  rnf_vec_t dvm_rnf_mask_r;
  logic [NUM_RNI-1:0] dvm_rnd_mask_r;

  // Address map
  logic [MAP_REGIONS-1:0] region_valid_r;
  logic [MAP_REGIONS-1:0][ADDR_W-1:BASE_LSB] region_base_r;
  region_size_t [MAP_REGIONS-1:0] region_size_r;
  addr_t [MAP_REGIONS-1:0] region_mask_r;
  addr_t [MAP_REGIONS-1:0] size_masks;
  node_id_t [MAP_REGIONS-1:0] region_nid_r;

  // Error records and counters
  logic [ERR_SOURCES-1:0] rec_valid_r;
  err_sev_e [ERR_SOURCES-1:0] rec_sev_r;
  logic [ERR_SOURCES-1:0][OVF_W-1:0] rec_ovf_r;
  addr_t [ERR_SOURCES-1:0] rec_addr_r;
  logic [ERR_SOURCES-1:0][31:0] rec_info_r;
  logic [ERR_SOURCES-1:0] rec_clear;
  logic [ERR_SOURCES-1:0] irq_pending;
  logic [ERR_SOURCES-1:0] irq_enable_r;
  logic [CE_SOURCES-1:0][CE_W-1:0] ce_count_r;

  // Write data merged with the current value under the byte strobes
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Mask of a naturally aligned region of 2^size bytes
  function automatic addr_t size_mask(input region_size_t size);
    return ~((addr_t'(1) << size) - addr_t'(1));
  endfunction

  // Keep a region size within the supported range
  function automatic region_size_t clamp_size(input region_size_t size);
    if (size < region_size_t'(REGION_SIZE_MIN)) begin
      return region_size_t'(REGION_SIZE_MIN);
    end
    if (size > region_size_t'(REGION_SIZE_MAX)) begin
      return region_size_t'(REGION_SIZE_MAX);
    end
    return size;
  endfunction

  // Registers that only change in the drained state, by address
  function automatic logic mode_reg(input logic [APB_AW-1:0] addr);
    if (addr inside {ADDR_RNF_BASE, ADDR_RNI_BASE, ADDR_HASH_CTRL, ADDR_DIRECT_CTRL, ADDR_STASH_EN,
                     ADDR_WDOG_LIMIT, ADDR_SCRUB_INTERVAL, ADDR_CLASS_FLOOR, ADDR_GROUP_POLICY,
                     ADDR_DVM_CTRL, ADDR_DVM_RNF_MASK, ADDR_DVM_RND_MASK}) begin
      return 1'b1;
    end
    if (addr[APB_AW-1:4] == ADDR_WAY_MASK[APB_AW-1:4]) begin
      return 1'b1;
    end
    if ((addr[APB_AW-1:4] == ADDR_GROUP_MAP[APB_AW-1:4]) && (addr[3:2] < 2'(MAP_WORDS))) begin
      return 1'b1;
    end
    return (addr[APB_AW-1:8] == ADDR_REGION[APB_AW-1:8]) && (addr[7:4] < 4'(MAP_REGIONS)) &&
        (addr[3:2] != 2'd3);
  endfunction

  // Hold PREADY low through reset and the cycle after it. The register clears only
  // at the first reset edge, so the reset itself closes the first cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Take the address, write data and strobes in the setup phase, as they hold
  // until the access ends, and decode them there. This keeps the input delays
  // of the APB port off the write enables and the read multiplexer.
  always_ff @(posedge i_clk) begin
    if (!i_penable) begin
      addr_r <= i_paddr;
      wdata_r <= i_pwdata;
      strb_r <= i_pstrb;
      mode_sel_r <= mode_reg(i_paddr);
      write_size_r <= clamp_size(i_pwdata[5:0]);
    end
  end

  // Hold a read for one wait state while its data is registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r <= 1'b0;
    end else begin
      read_wait_r <= i_psel && !i_penable && !i_pwrite;
    end
  end

  assign access = i_psel && i_penable && o_pready;
  assign write = access && i_pwrite;
  assign wr_region = addr_r[6:4];

  // Read address fields
  assign word_lo = addr_r[5:2];
  assign word_hi = addr_r[7:4];
  assign region_idx = addr_r[6:4];
  assign err_idx = addr_r[7:4];
  assign map_word = addr_r[3:2];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{strb_r[b]}};
    end
  end

  assign drained = drain_r && (&i_idle);

  // Find writes that would change a mode register
  always_comb begin
    mode_addr = mode_sel_r;

    // A CTRL write may always change the drain request, and its mode bits only when drained
    if ((addr_r == ADDR_CTRL) &&
        (((wdata_r[CTRL_SCRUB_EN:CTRL_BCAST_ALL] ^ {scrub_en_r, poison_err_r, bcast_all_r}) &
          wmask[CTRL_SCRUB_EN:CTRL_BCAST_ALL]) != '0)) begin
      mode_addr = 1'b1;
    end
  end

  assign mode_refused = write && mode_addr && !drained;
  assign wr_ok = write && !mode_refused;

  // Control register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
      bcast_all_r <= 1'b0;
      poison_err_r <= 1'b0;
      scrub_en_r <= 1'b0;
      degrade_clear_r <= 1'b0;
      fence_clear_r <= 1'b0;
      absorb_clear_r <= 1'b0;
      vb_absorb_clear_r <= 1'b0;
    end else begin
      degrade_clear_r <= wr_ok && (addr_r == ADDR_DEGRADE_CLEAR) && strb_r[0] && wdata_r[0];
      fence_clear_r <= wr_ok && (addr_r == ADDR_FENCE_CLEAR) && strb_r[0] && wdata_r[0];
      absorb_clear_r <= wr_ok && (addr_r == ADDR_ABSORB_CLEAR) && strb_r[0] &&
          wdata_r[ABSORB_TRACKER];
      vb_absorb_clear_r <= wr_ok && (addr_r == ADDR_ABSORB_CLEAR) && strb_r[0] &&
          wdata_r[ABSORB_VICTIM];
      if (wr_ok && (addr_r == ADDR_CTRL) && strb_r[0]) begin
        drain_r <= wdata_r[CTRL_DRAIN];
        bcast_all_r <= wdata_r[CTRL_BCAST_ALL];
        poison_err_r <= wdata_r[CTRL_POISON_ERR];
        scrub_en_r <= wdata_r[CTRL_SCRUB_EN];
      end
    end
  end

  // Mode registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rnf_base_r <= '0;
      rni_base_r <= node_id_t'(NUM_RNF);
      hash_check_en_r <= 1'b0;
      dct_en_r <= 1'b0;
      dmt_en_r <= 1'b0;
      dwt_en_r <= 1'b0;
      stash_en_r <= '0;
      wdog_limit_r <= '1;
      scrub_interval_r <= '0;
      floor_r <= '0;
      policy_r <= {GROUPS{ALLOC_ALL}};
      way_mask_r <= '1;
      group_of_r <= '0;
      dvm_en_r <= 1'b0;
      dvm_rnf_mask_r <= '0;
      dvm_rnd_mask_r <= '0;
    end else if (wr_ok) begin
      case (addr_r)
        ADDR_RNF_BASE: rnf_base_r <= node_id_t'(merge(32'(rnf_base_r), wdata_r, wmask));
        ADDR_RNI_BASE: rni_base_r <= node_id_t'(merge(32'(rni_base_r), wdata_r, wmask));
        ADDR_HASH_CTRL: hash_check_en_r <= strb_r[0] ? wdata_r[0] : hash_check_en_r;
        ADDR_DIRECT_CTRL: begin
          if (strb_r[0]) begin
            dct_en_r <= wdata_r[0];
            dmt_en_r <= wdata_r[1];
            dwt_en_r <= wdata_r[2];
          end
        end
        ADDR_STASH_EN: stash_en_r <= merge(stash_en_r, wdata_r, wmask);
        ADDR_WDOG_LIMIT: wdog_limit_r <= 12'(merge(32'(wdog_limit_r), wdata_r, wmask));
        ADDR_SCRUB_INTERVAL: scrub_interval_r <= 16'(merge(32'(scrub_interval_r), wdata_r, wmask));
        ADDR_CLASS_FLOOR: begin
          for (int c = 0; c < QOS_CLASSES; c++) begin
            if (strb_r[c]) begin
              floor_r[c] <= wdata_r[8*c+:TRK_ID_W+1];
            end
          end
        end
        ADDR_GROUP_POLICY: begin
          if (strb_r[0]) begin
            for (int g = 0; g < GROUPS; g++) begin
              policy_r[g] <= alloc_policy_e'(wdata_r[2*g+:2]);
            end
          end
        end
        ADDR_DVM_CTRL: dvm_en_r <= strb_r[0] ? wdata_r[0] : dvm_en_r;
        ADDR_DVM_RNF_MASK: dvm_rnf_mask_r <= merge(dvm_rnf_mask_r, wdata_r, wmask);
        ADDR_DVM_RND_MASK: dvm_rnd_mask_r <= NUM_RNI'(merge(32'(dvm_rnd_mask_r), wdata_r, wmask));
        default: begin
          if (addr_r[APB_AW-1:4] == ADDR_WAY_MASK[APB_AW-1:4]) begin
            way_mask_r[addr_r[3:2]] <=
                way_mask_t'(merge(32'(way_mask_r[addr_r[3:2]]), wdata_r, wmask));
          end
          if (addr_r[APB_AW-1:4] == ADDR_GROUP_MAP[APB_AW-1:4]) begin
            for (int w = 0; w < MAP_WORDS; w++) begin
              for (int k = 0; k < 16; k++) begin
                if ((addr_r[3:2] == 2'(w)) && strb_r[k/4]) begin
                  group_of_r[16*w+k] <= wdata_r[GROUP_MAP_W*k+:GROUP_MAP_W];
                end
              end
            end
          end
        end
      endcase
    end
  end

  // Address-map regions
  assign base_lo_wr = merge({region_base_r[wr_region][31:BASE_LSB], BASE_LSB'(0)}, wdata_r, wmask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_valid_r <= '0;
      region_base_r  <= '0;
      region_size_r  <= {MAP_REGIONS{region_size_t'(REGION_SIZE_MIN)}};
      region_nid_r   <= '0;
    end else if (wr_ok && (addr_r[APB_AW-1:8] == ADDR_REGION[APB_AW-1:8]) &&
                 (addr_r[7:4] < 4'(MAP_REGIONS))) begin
      case (addr_r[3:2])
        2'd0: region_base_r[wr_region][31:BASE_LSB] <= base_lo_wr[31:BASE_LSB];
        2'd1: begin
          region_base_r[wr_region][ADDR_W-1:32] <=
              16'(merge(32'(region_base_r[wr_region][ADDR_W-1:32]), wdata_r, wmask));
        end
        2'd2: begin
          if (strb_r[0]) begin
            region_size_r[wr_region] <= write_size_r;
          end
          if (strb_r[1]) begin
            region_nid_r[wr_region] <= wdata_r[8+:NODE_ID_W];
          end
          if (strb_r[3]) begin
            region_valid_r[wr_region] <= wdata_r[31];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Derive each mask from the stored size a cycle after the size is written,
  // which keeps the wide mask off the APB write enables
  always_comb begin
    for (int r = 0; r < MAP_REGIONS; r++) begin
      size_masks[r] = size_mask(region_size_r[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_mask_r <= {MAP_REGIONS{size_mask(region_size_t'(REGION_SIZE_MIN))}};
    end else begin
      region_mask_r <= size_masks;
    end
  end

  // Error records keep the first error and count the rest
  always_comb begin
    for (int s = 0; s < ERR_SOURCES; s++) begin
      rec_clear[s] = write && (addr_r == (ADDR_ERR + APB_AW'(16 * s))) && strb_r[0] && wdata_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      rec_sev_r   <= {ERR_SOURCES{ERR_SEV_CORRECTED}};
      rec_ovf_r   <= '0;
      rec_addr_r  <= '0;
      rec_info_r  <= '0;
    end else begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        if (i_err_valid[s] && (!rec_valid_r[s] || rec_clear[s])) begin
          rec_valid_r[s] <= 1'b1;
          rec_sev_r[s]   <= i_err[s].sev;
          rec_ovf_r[s]   <= '0;
          rec_addr_r[s]  <= i_err[s].addr;
          rec_info_r[s]  <= i_err[s].info;
        end else if (i_err_valid[s]) begin
          if (rec_ovf_r[s] != '1) begin
            rec_ovf_r[s] <= rec_ovf_r[s] + 1'b1;
          end
        end else if (rec_clear[s]) begin
          rec_valid_r[s] <= 1'b0;
          rec_sev_r[s]   <= ERR_SEV_CORRECTED;
          rec_ovf_r[s]   <= '0;
        end
      end
    end
  end

  // Corrected-error counters saturate and clear on any write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_count_r <= '0;
    end else begin
      for (int c = 0; c < CE_SOURCES; c++) begin
        if (write && (addr_r == (ADDR_CE_COUNT + APB_AW'(4 * c))) && (strb_r != '0)) begin
          ce_count_r[c] <= CE_W'(i_ce[c]);
        end else if (i_ce[c] && (ce_count_r[c] != '1)) begin
          ce_count_r[c] <= ce_count_r[c] + 1'b1;
        end
      end
    end
  end

  // Interrupt on any enabled uncorrected or fatal record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
    end else if (write && (addr_r == ADDR_IRQ_ENABLE)) begin
      irq_enable_r <= ERR_SOURCES'(merge(32'(irq_enable_r), wdata_r, wmask));
    end
  end

  always_comb begin
    for (int s = 0; s < ERR_SOURCES; s++) begin
      irq_pending[s] = rec_valid_r[s] && (rec_sev_r[s] != ERR_SEV_CORRECTED);
    end
  end

  assign o_err_irq = |(irq_pending & irq_enable_r);

  // Read multiplexer
  always_comb begin
    rdata = '0;
    case (addr_r)
      ADDR_ID: rdata = ID_VALUE;
      ADDR_CTRL: rdata = 32'({scrub_en_r, poison_err_r, bcast_all_r, drain_r});
      ADDR_STATUS: begin
        rdata = {
          (16 - IDLE_UNITS)'(0), i_idle, 12'd0, i_fence_all, i_fence_any, i_init_done, drained
        };
      end
      ADDR_RNF_BASE: rdata = 32'(rnf_base_r);
      ADDR_RNI_BASE: rdata = 32'(rni_base_r);
      ADDR_HASH_CTRL: rdata = 32'(hash_check_en_r);
      ADDR_DIRECT_CTRL: rdata = 32'({dwt_en_r, dmt_en_r, dct_en_r});
      ADDR_STASH_EN: rdata = stash_en_r;
      ADDR_WDOG_LIMIT: rdata = 32'(wdog_limit_r);
      ADDR_SCRUB_INTERVAL: rdata = 32'(scrub_interval_r);
      ADDR_CLASS_FLOOR: begin
        for (int c = 0; c < QOS_CLASSES; c++) begin
          rdata[8*c+:TRK_ID_W+1] = floor_r[c];
        end
      end
      ADDR_GROUP_POLICY: rdata = 32'(policy_r);
      ADDR_DVM_CTRL: rdata = 32'(dvm_en_r);
      ADDR_DVM_RNF_MASK: rdata = dvm_rnf_mask_r;
      ADDR_DVM_RND_MASK: rdata = 32'(dvm_rnd_mask_r);
      ADDR_VB_ABSORBED: rdata = 32'(i_vb_absorbed);
      ADDR_IRQ_ENABLE: rdata = 32'(irq_enable_r);
      ADDR_IRQ_STATUS: rdata = 32'(irq_pending);
      default: begin
        if (addr_r[APB_AW-1:4] == ADDR_WAY_MASK[APB_AW-1:4]) begin
          rdata = 32'(way_mask_r[addr_r[3:2]]);
        end
        if (addr_r[APB_AW-1:4] == ADDR_GROUP_MAP[APB_AW-1:4]) begin
          for (int w = 0; w < MAP_WORDS; w++) begin
            if (map_word == 2'(w)) begin
              for (int k = 0; k < 16; k++) begin
                rdata[GROUP_MAP_W*k+:GROUP_MAP_W] = group_of_r[16*w+k];
              end
            end
          end
        end
        if ((addr_r[APB_AW-1:8] == ADDR_REGION[APB_AW-1:8]) && (word_hi < 4'(MAP_REGIONS))) begin
          case (addr_r[3:2])
            2'd0: rdata = {region_base_r[region_idx][31:BASE_LSB], BASE_LSB'(0)};
            2'd1: rdata = 32'(region_base_r[region_idx][ADDR_W-1:32]);
            2'd2: begin
              rdata = {
                region_valid_r[region_idx],
                15'd0,
                1'b0,
                region_nid_r[region_idx],
                2'd0,
                region_size_r[region_idx]
              };
            end
            default: rdata = '0;
          endcase
        end
        if (addr_r[APB_AW-1:7] == ADDR_VB_ABSORB_ADDR[APB_AW-1:7]) begin
          for (int v = 0; v < VB_TXN_IDS; v++) begin
            if (addr_r[6:3] == 4'(v)) begin
              rdata = addr_r[2] ? 32'({i_vb_absorb_addr[v], LINE_OFF_W'(0)} >> 32) :
                                      32'({i_vb_absorb_addr[v], LINE_OFF_W'(0)});
            end
          end
        end
        if (addr_r[APB_AW-1:8] == ADDR_ERR[APB_AW-1:8]) begin
          for (int e = 0; e < ERR_SOURCES; e++) begin
            if (err_idx == 4'(e)) begin
              case (addr_r[3:2])
                2'd0: rdata = {16'd0, rec_ovf_r[e], 5'd0, rec_sev_r[e], rec_valid_r[e]};
                2'd1: rdata = rec_addr_r[e][31:0];
                2'd2: rdata = 32'(rec_addr_r[e][ADDR_W-1:32]);
                default: rdata = rec_info_r[e];
              endcase
            end
          end
        end
        if ((addr_r[APB_AW-1:8] == ADDR_CE_COUNT[APB_AW-1:8]) && (addr_r[7:6] == 2'd0)) begin
          for (int c = 0; c < CE_SOURCES; c++) begin
            if (word_lo == 4'(c)) begin
              rdata = 32'(ce_count_r[c]);
            end
          end
        end
      end
    endcase
  end

  // Register the read data in the first access cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (read_wait_r) begin
      rdata_r <= rdata;
    end
  end

  assign o_prdata  = rdata_r;
  assign o_pready  = i_rst_n && ready_r && !read_wait_r;
  assign o_pslverr = mode_refused;

  // Configuration out
  always_comb begin
    o_cfg = '0;
    for (int r = 0; r < MAP_REGIONS; r++) begin
      o_cfg.region[r].valid = region_valid_r[r];
      o_cfg.region[r].base = {region_base_r[r], BASE_LSB'(0)};
      o_cfg.region[r].mask = region_mask_r[r];
      o_cfg.region[r].mem_nid = region_nid_r[r];
    end
    o_cfg.rnf_base = rnf_base_r;
    o_cfg.rni_base = rni_base_r;
    o_cfg.hash_check_en = hash_check_en_r;
    o_cfg.floor = floor_r;
    o_cfg.policy = policy_r;
    o_cfg.way_mask = way_mask_r;
    o_cfg.group_of = group_of_r;
    o_cfg.dct_en = dct_en_r;
    o_cfg.dmt_en = dmt_en_r;
    o_cfg.dwt_en = dwt_en_r;
    o_cfg.stash_en = stash_en_r;
    o_cfg.bcast_all = bcast_all_r;
    o_cfg.wdog_limit = wdog_limit_r;
    o_cfg.poison_mode_err = poison_err_r;
    o_cfg.scrub_en = scrub_en_r;
    o_cfg.scrub_interval = scrub_interval_r;
    o_cfg.dvm_en = dvm_en_r;
    o_cfg.dvm_rnf_mask = dvm_rnf_mask_r;
    o_cfg.dvm_rnd_mask = dvm_rnd_mask_r;
  end

  assign o_drain_req = drain_r;
  assign o_degrade_clear = degrade_clear_r;
  assign o_fence_clear = fence_clear_r;
  assign o_absorb_clear = absorb_clear_r;
  assign o_vb_absorb_clear = vb_absorb_clear_r;

  // Protection attributes are accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // Assertions
  a_mode_write_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drained && $stable(
      region_size_r
  ) |=> $stable(
      o_cfg
  ));

  a_mask_follows_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      region_size_r
  ) |-> region_mask_r == size_masks);

  a_error_only_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> write);

  a_ready_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |=> ready_r);

  a_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && !i_pwrite && !o_pready |=> o_pready);

  a_write_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && i_pwrite |-> o_pready);

  a_setup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable |-> i_paddr == addr_r &&
                   (!i_pwrite || (i_pwdata == wdata_r && i_pstrb == strb_r)))
  else $error("APB address or write data changed between the setup and access phases");

  a_mode_refused_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_refused |=> $stable(
      o_cfg
  ) && $stable(
      drain_r
  ))
  else $error("a refused mode write changed the configuration");

  a_degrade_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write && addr_r == ADDR_DEGRADE_CLEAR && wdata_r[0] && strb_r[0] |=>
                   o_degrade_clear);

endmodule
