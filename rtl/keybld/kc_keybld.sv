module kc_keybld
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     pv_enable,
    input logic                     pv_valid,
    input logic [         PV_W-1:0] pv_data,
    input logic [PROFILE_IDX_W-1:0] pv_profile,
    input logic [     PV_TAG_W-1:0] pv_tag,

    input logic [EPOCH_W-1:0] upd_keybld_epoch,
    input logic               tmem_keybld_init_done,

    input logic                              host_keybld_prof_we,
    input logic          [PROFILE_IDX_W-1:0] host_keybld_prof_addr,
    input kc_profile_t                       host_keybld_prof_wdata,
    input kc_range_cfg_t                     host_keybld_range_cfg [RANGE_N],

    output kc_lkp_meta_t               keybld_all_meta_s4,
    output logic                       keybld_all_init_s4,
    output kc_em_key_t                 keybld_em_key_s4,
    output kc_lpm_key_t                keybld_lpm_key_s4,
    output kc_acl_key_t                keybld_acl_key_s4,
    output logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    output logic         [        2:0] keybld_res_enables_s4,
    output logic                       keybld_res_em_first_s4,
    output logic                       keybld_res_em_fallback_s4
);

  localparam int LpmVrfBytes = 2;
  localparam int LpmAddrBytes = LPM_SEL_N - LpmVrfBytes;
  localparam int LpmV4Bytes = LPM_V4_LEN_MAX / 8;
  localparam int AclBytesW = ACL_KEY_WIDE_W - RANGE_N;
  localparam int AclNarrowBytesW = ACL_KEY_NARROW_W - RANGE_N;

  logic                                  keybld_pv_accept;

  kc_lkp_meta_t                          keybld_meta_s0;
  kc_lkp_meta_t                          keybld_meta_s1;
  kc_lkp_meta_t                          keybld_meta_s2;
  kc_lkp_meta_t                          keybld_meta_s3;
  logic                                  keybld_init_s0;
  logic                                  keybld_init_s1;
  logic                                  keybld_init_s2;
  logic                                  keybld_init_s3;

  logic         [         PV_W-1:0]      keybld_pv_data_s0;
  logic         [         PV_W-1:0]      keybld_pv_data_s1;
  logic         [         PV_W-1:0]      keybld_pv_data_s2;
  logic         [              7:0]      keybld_pv_byte_s2       [PV_BYTES];

  logic         [    PROFILE_W-1:0]      keybld_prof_rdata;
  kc_profile_t                           keybld_profile_s2;
  logic         [    PROFILE_N-1:0]      keybld_prof_written_q;
  logic                                  keybld_prof_live_c1;
  logic                                  keybld_prof_live_s1;

  logic         [     EM_SEL_N-1:0][7:0] keybld_em_byte_c3;
  logic         [    LPM_SEL_N-1:0][7:0] keybld_lpm_byte_c3;
  logic         [    ACL_SEL_N-1:0][7:0] keybld_acl_byte_c3;
  logic         [     EM_SEL_N-1:0][7:0] keybld_em_mask_c3;
  logic         [    LPM_SEL_N-1:0][7:0] keybld_lpm_mask_c3;
  logic         [    ACL_SEL_N-1:0][7:0] keybld_acl_mask_c3;

  logic         [     EM_SEL_N-1:0][7:0] keybld_em_byte_s3;
  logic         [    LPM_SEL_N-1:0][7:0] keybld_lpm_byte_s3;
  logic         [    ACL_SEL_N-1:0][7:0] keybld_acl_byte_s3;
  logic         [     EM_SEL_N-1:0][7:0] keybld_em_mask_s3;
  logic         [    LPM_SEL_N-1:0][7:0] keybld_lpm_mask_s3;
  logic         [    ACL_SEL_N-1:0][7:0] keybld_acl_mask_s3;
  logic                                  keybld_em_enable_s3;
  logic                                  keybld_em_wide_s3;
  logic                                  keybld_lpm_enable_s3;
  logic                                  keybld_lpm_ipv6_s3;
  logic                                  keybld_acl_enable_s3;
  logic                                  keybld_acl_wide_s3;
  logic         [        VRF_W-1:0]      keybld_lpm_vrf_s3;
  logic                                  keybld_em_first_s3;
  logic                                  keybld_em_fallback_s3;

  logic         [     EM_SEL_N-1:0][7:0] keybld_em_masked_c4;
  logic         [    LPM_SEL_N-1:0][7:0] keybld_lpm_masked_c4;
  logic         [    ACL_SEL_N-1:0][7:0] keybld_acl_masked_c4;
  logic         [EM_KEY_WIDE_W-1:0]      keybld_em_bits_c4;
  // the upper nibble of the first vrf byte lies outside the 12-bit vrf
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [8*LpmVrfBytes-1:0]      keybld_lpm_vrf_field_c4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        VRF_W-1:0]      keybld_lpm_vrf_c4;
  logic         [   LPM_ADDR_W-1:0]      keybld_lpm_addr_c4;
  logic         [    AclBytesW-1:0]      keybld_acl_bits_c4;

  logic                                  keybld_em_valid_s4;
  logic                                  keybld_lpm_valid_s4;
  logic                                  keybld_acl_valid_s4;
  logic                                  keybld_em_wide_s4;
  logic                                  keybld_lpm_ipv6_s4;
  logic                                  keybld_acl_wide_s4;
  logic         [EM_KEY_WIDE_W-1:0]      keybld_em_bits_s4;
  logic         [        VRF_W-1:0]      keybld_lpm_vrf_s4;
  logic         [   LPM_ADDR_W-1:0]      keybld_lpm_addr_s4;
  logic         [    AclBytesW-1:0]      keybld_acl_bits_s4;
  logic         [      RANGE_N-1:0]      range_keybld_hits_s4;

  // input register
  assign keybld_pv_accept = pv_valid & pv_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_meta_s0 <= '0;
      keybld_init_s0 <= 1'b0;
    end else begin
      keybld_meta_s0.valid <= keybld_pv_accept;
      if (keybld_pv_accept) begin
        keybld_meta_s0.tag     <= pv_tag;
        keybld_meta_s0.profile <= pv_profile;
        keybld_meta_s0.epoch   <= upd_keybld_epoch;
        keybld_init_s0         <= tmem_keybld_init_done;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_pv_accept) begin
      keybld_pv_data_s0 <= pv_data;
    end
  end

  // meta carry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_meta_s1 <= '0;
      keybld_init_s1 <= 1'b0;
    end else begin
      keybld_meta_s1.valid <= keybld_meta_s0.valid;
      if (keybld_meta_s0.valid) begin
        keybld_meta_s1.tag     <= keybld_meta_s0.tag;
        keybld_meta_s1.profile <= keybld_meta_s0.profile;
        keybld_meta_s1.epoch   <= keybld_meta_s0.epoch;
        keybld_init_s1         <= keybld_init_s0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_meta_s2 <= '0;
      keybld_init_s2 <= 1'b0;
    end else begin
      keybld_meta_s2.valid <= keybld_meta_s1.valid;
      if (keybld_meta_s1.valid) begin
        keybld_meta_s2.tag     <= keybld_meta_s1.tag;
        keybld_meta_s2.profile <= keybld_meta_s1.profile;
        keybld_meta_s2.epoch   <= keybld_meta_s1.epoch;
        keybld_init_s2         <= keybld_init_s1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_meta_s3 <= '0;
      keybld_init_s3 <= 1'b0;
    end else begin
      keybld_meta_s3.valid <= keybld_meta_s2.valid;
      if (keybld_meta_s2.valid) begin
        keybld_meta_s3.tag     <= keybld_meta_s2.tag;
        keybld_meta_s3.profile <= keybld_meta_s2.profile;
        keybld_meta_s3.epoch   <= keybld_meta_s2.epoch;
        keybld_init_s3         <= keybld_init_s2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_all_meta_s4 <= '0;
      keybld_all_init_s4 <= 1'b0;
    end else begin
      keybld_all_meta_s4.valid <= keybld_meta_s3.valid;
      if (keybld_meta_s3.valid) begin
        keybld_all_meta_s4.tag     <= keybld_meta_s3.tag;
        keybld_all_meta_s4.profile <= keybld_meta_s3.profile;
        keybld_all_meta_s4.epoch   <= keybld_meta_s3.epoch;
        keybld_all_init_s4         <= keybld_init_s3;
      end
    end
  end

  // parse vector delay
  always_ff @(posedge clk) begin
    if (keybld_meta_s0.valid) begin
      keybld_pv_data_s1 <= keybld_pv_data_s0;
    end
    if (keybld_meta_s1.valid) begin
      keybld_pv_data_s2 <= keybld_pv_data_s1;
    end
  end

  // profile ram
  kc_sram_1r1w #(
      .WIDTH(PROFILE_W),
      .DEPTH(PROFILE_N)
  ) u_profile_ram (
      .clk  (clk),
      .re   (keybld_meta_s0.valid),
      .raddr(keybld_meta_s0.profile),
      .rdata(keybld_prof_rdata),
      .we   (host_keybld_prof_we),
      .waddr(host_keybld_prof_addr),
      .wdata(host_keybld_prof_wdata)
  );

  // rows never written since reset read as all zero, the ram itself is not reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_prof_written_q <= '0;
    end else if (host_keybld_prof_we) begin
      keybld_prof_written_q[host_keybld_prof_addr] <= 1'b1;
    end
  end

  assign keybld_prof_live_c1 = keybld_prof_written_q[keybld_meta_s0.profile]
      || (host_keybld_prof_we && host_keybld_prof_addr == keybld_meta_s0.profile);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_prof_live_s1 <= 1'b0;
    end else if (keybld_meta_s0.valid) begin
      keybld_prof_live_s1 <= keybld_prof_live_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_meta_s1.valid) begin
      keybld_profile_s2 <= keybld_prof_live_s1 ? keybld_prof_rdata : '0;
    end
  end

  // byte select
  for (genvar n = 0; n < PV_BYTES; n++) begin : g_pv_byte
    assign keybld_pv_byte_s2[n] = keybld_pv_data_s2[PV_W-1-8*n-:8];
  end

  always_comb begin
    for (int i = 0; i < EM_SEL_N; i++) begin
      keybld_em_byte_c3[i] = keybld_pv_byte_s2[keybld_profile_s2.em_sel[i].pv_byte];
      keybld_em_mask_c3[i] = keybld_profile_s2.em_sel[i].mask;
    end
    for (int i = 0; i < LPM_SEL_N; i++) begin
      keybld_lpm_byte_c3[i] = keybld_pv_byte_s2[keybld_profile_s2.lpm_sel[i].pv_byte];
      keybld_lpm_mask_c3[i] = keybld_profile_s2.lpm_sel[i].mask;
    end
    for (int i = 0; i < ACL_SEL_N; i++) begin
      keybld_acl_byte_c3[i] = keybld_pv_byte_s2[keybld_profile_s2.acl_sel[i].pv_byte];
      keybld_acl_mask_c3[i] = keybld_profile_s2.acl_sel[i].mask;
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_meta_s2.valid) begin
      keybld_em_byte_s3     <= keybld_em_byte_c3;
      keybld_lpm_byte_s3    <= keybld_lpm_byte_c3;
      keybld_acl_byte_s3    <= keybld_acl_byte_c3;
      keybld_em_mask_s3     <= keybld_em_mask_c3;
      keybld_lpm_mask_s3    <= keybld_lpm_mask_c3;
      keybld_acl_mask_s3    <= keybld_acl_mask_c3;
      keybld_em_enable_s3   <= keybld_profile_s2.em_enable;
      keybld_em_wide_s3     <= keybld_profile_s2.em_wide;
      keybld_lpm_enable_s3  <= keybld_profile_s2.lpm_enable;
      keybld_lpm_ipv6_s3    <= keybld_profile_s2.lpm_ipv6;
      keybld_acl_enable_s3  <= keybld_profile_s2.acl_enable;
      keybld_acl_wide_s3    <= keybld_profile_s2.acl_wide;
      keybld_lpm_vrf_s3     <= keybld_profile_s2.lpm_vrf;
      keybld_em_first_s3    <= keybld_profile_s2.res_em_first;
      keybld_em_fallback_s3 <= keybld_profile_s2.res_em_fallback;
    end
  end

  // range checkers
  kc_range_chk u_range_chk (
      .clk                    (clk),
      .keybld_range_valid_s2  (keybld_meta_s2.valid),
      .keybld_range_valid_s3  (keybld_meta_s3.valid),
      .keybld_range_pv_data_s2(keybld_pv_data_s2),
      .keybld_range_mask_s2   (keybld_profile_s2.acl_range_mask),
      .host_keybld_range_cfg  (host_keybld_range_cfg),
      .range_keybld_hits_s4   (range_keybld_hits_s4)
  );

  // mask
  assign keybld_em_masked_c4  = keybld_em_byte_s3 & keybld_em_mask_s3;
  assign keybld_lpm_masked_c4 = keybld_lpm_byte_s3 & keybld_lpm_mask_s3;
  assign keybld_acl_masked_c4 = keybld_acl_byte_s3 & keybld_acl_mask_s3;

  // em key
  always_comb begin
    keybld_em_bits_c4 = '0;
    for (int i = 0; i < EM_SEL_N; i++) begin
      if (keybld_em_wide_s3) begin
        keybld_em_bits_c4[EM_KEY_WIDE_W-1-8*i-:8] = keybld_em_masked_c4[i];
      end else if (i < EM_KEY_NARROW_BYTES) begin
        keybld_em_bits_c4[EM_KEY_NARROW_W-1-8*i-:8] = keybld_em_masked_c4[i];
      end
    end
  end

  // lpm key
  assign keybld_lpm_vrf_field_c4 = {keybld_lpm_masked_c4[0], keybld_lpm_masked_c4[1]};
  assign keybld_lpm_vrf_c4 = keybld_lpm_vrf_field_c4[VRF_W-1:0] | keybld_lpm_vrf_s3;

  always_comb begin
    keybld_lpm_addr_c4 = '0;
    for (int i = 0; i < LpmAddrBytes; i++) begin
      if (keybld_lpm_ipv6_s3 || i < LpmV4Bytes) begin
        keybld_lpm_addr_c4[LPM_ADDR_W-1-8*i-:8] = keybld_lpm_masked_c4[LpmVrfBytes+i];
      end
    end
  end

  // acl key
  always_comb begin
    keybld_acl_bits_c4 = '0;
    for (int i = 0; i < ACL_SEL_N; i++) begin
      if (keybld_acl_wide_s3) begin
        keybld_acl_bits_c4[AclBytesW-1-8*i-:8] = keybld_acl_masked_c4[i];
      end else if (i < ACL_KEY_NARROW_BYTES) begin
        keybld_acl_bits_c4[AclNarrowBytesW-1-8*i-:8] = keybld_acl_masked_c4[i];
      end
    end
  end

  // key register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keybld_em_valid_s4  <= 1'b0;
      keybld_lpm_valid_s4 <= 1'b0;
      keybld_acl_valid_s4 <= 1'b0;
    end else begin
      keybld_em_valid_s4  <= keybld_meta_s3.valid & keybld_em_enable_s3;
      keybld_lpm_valid_s4 <= keybld_meta_s3.valid & keybld_lpm_enable_s3;
      keybld_acl_valid_s4 <= keybld_meta_s3.valid & keybld_acl_enable_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_meta_s3.valid) begin
      keybld_em_wide_s4         <= keybld_em_wide_s3;
      keybld_lpm_ipv6_s4        <= keybld_lpm_ipv6_s3;
      keybld_acl_wide_s4        <= keybld_acl_wide_s3;
      keybld_em_bits_s4         <= keybld_em_bits_c4;
      keybld_lpm_vrf_s4         <= keybld_lpm_vrf_c4;
      keybld_lpm_addr_s4        <= keybld_lpm_addr_c4;
      keybld_acl_bits_s4        <= keybld_acl_bits_c4;
      keybld_res_em_first_s4    <= keybld_em_first_s3;
      keybld_res_em_fallback_s4 <= keybld_em_fallback_s3;
    end
  end

  // outputs
  assign keybld_em_key_s4.valid = keybld_em_valid_s4;
  assign keybld_em_key_s4.wide = keybld_em_wide_s4;
  assign keybld_em_key_s4.key = keybld_em_bits_s4;

  assign keybld_lpm_key_s4.valid = keybld_lpm_valid_s4;
  assign keybld_lpm_key_s4.ipv6 = keybld_lpm_ipv6_s4;
  assign keybld_lpm_key_s4.vrf = keybld_lpm_vrf_s4;
  assign keybld_lpm_key_s4.addr = keybld_lpm_addr_s4;

  assign keybld_acl_key_s4.valid = keybld_acl_valid_s4;
  assign keybld_acl_key_s4.wide = keybld_acl_wide_s4;
  assign keybld_acl_key_s4.key = {keybld_acl_bits_s4, range_keybld_hits_s4};

  assign keybld_res_range_hits_s4 = range_keybld_hits_s4;
  assign keybld_res_enables_s4 = {keybld_em_valid_s4, keybld_lpm_valid_s4, keybld_acl_valid_s4};

endmodule
