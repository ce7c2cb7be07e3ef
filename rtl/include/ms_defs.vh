// ============================================================================
// ms_defs.vh : shared widths, fields, codes and formats
// ============================================================================

// ----------------------------------------------------------------------------
// Block sizes
// ----------------------------------------------------------------------------
localparam MS_MAX_LAYERS     = 8;
localparam MS_MAX_PORTS      = 16;
localparam MS_MAX_LEVELS     = 16;
localparam MS_MAX_LEAVES     = 64;
localparam MS_LANES          = 16;
localparam MS_SUBCARRIERS    = 12;
localparam MS_SYMBOLS        = 14;
localparam MS_TILE_VECTORS   = 168;
localparam MS_MAX_RB         = 273;
localparam MS_RINGS          = 4;
localparam MS_SLOTS          = 4;
localparam MS_PREFETCH       = 4;
localparam MS_READ_TAGS      = 32;
localparam MS_BURST_BEATS    = 16;
localparam MS_VECTOR_CYCLES  = 4;
localparam MS_VECTOR_CYCLES8 = 8;

// Layers and levels of one search half, and of one lane of the leaf bus
localparam MS_HALF_LAYERS    = 4;
localparam MS_HALF_LEVELS    = 8;

// Layers and ports that the validity check accepts
localparam MS_JOB_MAX_LAYERS = 8;
localparam MS_JOB_MAX_PORTS  = 16;

// ----------------------------------------------------------------------------
// Port widths
// ----------------------------------------------------------------------------
localparam MS_APB_AW         = 12;
localparam MS_AXI_AW         = 40;
localparam MS_AXI_DW         = 256;
localparam MS_AXI_SW         = 32;
localparam MS_AXI_IDW        = 5;
localparam MS_STREAM_DW      = 64;

// AXI attributes
localparam [3:0] MS_AXI_CACHE = 4'b0011;
localparam [2:0] MS_AXI_PROT  = 3'b000;
localparam [2:0] MS_AXI_SIZE  = 3'd5;
localparam [1:0] MS_AXI_INCR  = 2'b01;
localparam [1:0] MS_RESP_OKAY   = 2'b00;
localparam [1:0] MS_RESP_SLVERR = 2'b10;
localparam [1:0] MS_RESP_DECERR = 2'b11;
localparam MS_WRITE_OUTSTANDING = 16;

// ----------------------------------------------------------------------------
// Tags and tile records
// ----------------------------------------------------------------------------
localparam MS_TAG_W          = 2;
localparam MS_RING_W         = 2;
localparam MS_RB_W           = 9;
localparam MS_SC_W           = 4;
localparam MS_SYM_W          = 4;
localparam MS_VEC_IDX_W      = 8;

// Tile info record carried by every handover
localparam MS_TINFO_TAG_LSB   = 0;
localparam MS_TINFO_TILE_LSB  = 2;
localparam MS_TINFO_RELOAD    = 11;
localparam MS_TINFO_SPILL     = 12;
localparam MS_TINFO_KILL      = 13;
localparam MS_TINFO_LAST      = 14;
localparam MS_TINFO_EMPTY     = 15;
localparam MS_TINFO_PERMUTE   = 16;
localparam MS_TINFO_PART_LAST = 17;
localparam MS_TINFO_W         = 18;

// ----------------------------------------------------------------------------
// Descriptor (16 words of 32 bits)
// ----------------------------------------------------------------------------
localparam MS_DESC_WORDS     = 16;
localparam MS_DESC_W         = 512;

// word 0
localparam MS_D_RB_START_LSB = 0;
localparam MS_D_RB_START_W   = 9;
localparam MS_D_RB_COUNT_LSB = 16;
localparam MS_D_RB_COUNT_W   = 9;
// word 1
localparam MS_D_N_LSB        = 32 + 0;
localparam MS_D_N_W          = 4;
localparam MS_D_M_LSB        = 32 + 4;
localparam MS_D_M_W          = 4;
localparam MS_D_M_HI         = 32 + 10;
localparam MS_D_MOD_LSB      = 32 + 8;
localparam MS_D_MOD_W        = 2;
localparam MS_D_CLIP_LSB     = 32 + 16;
localparam MS_D_CLIP_W       = 8;
localparam MS_D_FLAG_IRQ     = 32 + 24;
localparam MS_D_FLAG_FENCE   = 32 + 25;
localparam MS_D_FLAG_SPILL   = 32 + 26;
localparam MS_D_FLAG_RELOAD  = 32 + 27;
localparam MS_D_FLAG_APRIORI = 32 + 28;
localparam MS_D_FLAG_STREAM  = 32 + 29;
localparam MS_D_FLAG_PERMUTE = 32 + 30;
// words 2 and 3, one byte per real level
localparam MS_D_SPAN_LSB     = 64;
localparam MS_D_SPAN_W       = 8;
// words 14 and 15, levels 8 to 15
localparam MS_D_SPAN_HI_LSB  = 448;
// word 4
localparam MS_D_COOKIE_LSB   = 128;
// words 5 to 9, low address words
localparam MS_D_Y_LO_LSB     = 160;
localparam MS_D_LLR_LO_LSB   = 192;
localparam MS_D_H_LO_LSB     = 224;
localparam MS_D_NOISE_LO_LSB = 256;
localparam MS_D_CTX_LO_LSB   = 288;
// words 10 and 11, high address bytes
localparam MS_D_Y_HI_LSB     = 320;
localparam MS_D_LLR_HI_LSB   = 328;
localparam MS_D_H_HI_LSB     = 336;
localparam MS_D_NOISE_HI_LSB = 344;
localparam MS_D_CTX_HI_LSB   = 352;
// words 12 and 13, pitches in bytes
localparam MS_D_Y_PITCH_LSB  = 384;
localparam MS_D_LLR_PITCH_LSB = 416;

// Modulation codes
localparam [1:0] MS_MOD_QPSK   = 2'd0;
localparam [1:0] MS_MOD_QAM16  = 2'd1;
localparam [1:0] MS_MOD_QAM64  = 2'd2;
localparam [1:0] MS_MOD_QAM256 = 2'd3;

// ----------------------------------------------------------------------------
// Completion record (8 words of 32 bits)
// ----------------------------------------------------------------------------
localparam MS_CMPL_W          = 256;
localparam MS_C_COOKIE_LSB    = 0;
localparam MS_C_STATUS_LSB    = 32;
localparam MS_C_RING_LSB      = 40;
localparam MS_C_SLOT_LSB      = 42;
localparam MS_C_INDEX_LSB     = 48;
localparam MS_C_VECTORS_LSB   = 64;
localparam MS_C_CLIPPED_LSB   = 96;
localparam MS_C_MISSING_LSB   = 128;
localparam MS_C_ERR_LO_LSB    = 160;
localparam MS_C_ERR_HI_LSB    = 192;
localparam MS_C_ERR_RESP_LSB  = 200;

// Status codes
localparam [7:0] MS_ST_OK       = 8'd0;
localparam [7:0] MS_ST_INVALID  = 8'd1;
localparam [7:0] MS_ST_ABORTED  = 8'd2;
localparam [7:0] MS_ST_RD_ERR   = 8'd3;
localparam [7:0] MS_ST_WR_ERR   = 8'd4;
localparam [7:0] MS_ST_FRAME_ERR = 8'd5;

// Error log codes
localparam [2:0] MS_ERR_NONE     = 3'd0;
localparam [2:0] MS_ERR_READ     = 3'd1;
localparam [2:0] MS_ERR_WRITE    = 3'd2;
localparam [2:0] MS_ERR_FRAME    = 3'd3;
localparam [2:0] MS_ERR_FETCH    = 3'd4;
localparam [2:0] MS_ERR_CMPL     = 3'd5;

// ERR_CLEAR fields
localparam MS_ERR_CLEAR_BIT       = 0;
localparam MS_ERR_CLEAR_COUNT_LSB = 16;

// ----------------------------------------------------------------------------
// Register map (byte offsets)
// ----------------------------------------------------------------------------
localparam [11:0] MS_REG_ID          = 12'h000;
localparam [11:0] MS_REG_BUILD       = 12'h004;
localparam [11:0] MS_REG_IRQ_STATUS  = 12'h010;
localparam [11:0] MS_REG_IRQ_ENABLE  = 12'h014;
localparam [11:0] MS_REG_ERR_INFO    = 12'h020;
localparam [11:0] MS_REG_ERR_ADDR_LO = 12'h024;
localparam [11:0] MS_REG_ERR_ADDR_HI = 12'h028;
localparam [11:0] MS_REG_ERR_CLEAR   = 12'h02C;
localparam [11:0] MS_REG_RING0       = 12'h100;
localparam [11:0] MS_REG_RING_STRIDE = 12'h040;
localparam [11:0] MS_REG_SLOT0       = 12'h400;
localparam [11:0] MS_REG_SLOT_STRIDE = 12'h080;

// Ring register offsets
localparam [5:0] MS_RR_BASE_LO     = 6'h00;
localparam [5:0] MS_RR_BASE_HI     = 6'h04;
localparam [5:0] MS_RR_SIZE        = 6'h08;
localparam [5:0] MS_RR_CMPL_LO     = 6'h0C;
localparam [5:0] MS_RR_CMPL_HI     = 6'h10;
localparam [5:0] MS_RR_PROD        = 6'h14;
localparam [5:0] MS_RR_FETCH       = 6'h18;
localparam [5:0] MS_RR_DONE        = 6'h1C;
localparam [5:0] MS_RR_CTRL        = 6'h20;
localparam [5:0] MS_RR_STATUS      = 6'h24;

// Ring control and status bits
localparam MS_RC_ENABLE      = 0;
localparam MS_RC_ABORT       = 1;
localparam MS_RC_WEIGHT_LSB  = 8;
localparam MS_RC_WEIGHT_W    = 4;
localparam MS_RS_ENABLED     = 0;
localparam MS_RS_ABORTING    = 1;
localparam MS_RS_HALTED      = 2;
localparam MS_RS_BUSY        = 3;

// Slot register offsets (descriptor words at 0x00 to 0x3C)
localparam [6:0] MS_SR_STATUS      = 7'h40;
localparam [6:0] MS_SR_INDEX       = 7'h44;

// Interrupt status bits
localparam MS_IRQ_DONE_LSB   = 0;
localparam MS_IRQ_ABORT_LSB  = 4;
localparam MS_IRQ_HALT_LSB   = 8;
localparam MS_IRQ_ERROR      = 12;
localparam MS_IRQ_W          = 13;

localparam [31:0] MS_ID_VALUE   = 32'h4D534C44;
localparam [15:0] MS_VERSION    = 16'h0104;

// ----------------------------------------------------------------------------
// ms_regs and ms_jobq
// ----------------------------------------------------------------------------
localparam MS_APB_DW          = 32;
localparam MS_APB_SW          = 4;
localparam MS_APB_PROT_W      = 3;
localparam MS_RESP_W          = 2;
localparam MS_RESP_ERR_BIT    = 1;
localparam MS_RING_IDX_W      = 16;
localparam MS_RING_SIZE_W     = 4;
localparam MS_STATUS_W        = 8;
localparam MS_ERR_CODE_W      = 3;
localparam MS_ERR_COUNT_W     = 16;
localparam MS_VERSION_W       = 16;
localparam MS_BUILD_ITERATIVE = 16;

// Register address fields: region, ring window and slot window
localparam MS_REGION_LSB      = 8;
localparam MS_REGION_W        = 4;
localparam MS_RING_OFS_W      = 6;
localparam MS_SLOT_OFS_W      = 7;
localparam MS_WORD_OFS_W      = 2;
localparam MS_DESC_WORD_W     = 4;

// Descriptors are 64-byte aligned and completion records 32-byte aligned
localparam MS_DESC_ALIGN_W    = 6;
localparam MS_CMPL_ALIGN_W    = 5;
localparam MS_CTX_ALIGN_W     = 6;
localparam MS_DESC_BEATS      = 2;

// Prefetch entries and the descriptor check
localparam MS_PREFETCH_W      = 2;
localparam MS_PREFETCH_COUNT_W = 3;
localparam MS_CHECK_STAGES    = 3;

// ----------------------------------------------------------------------------
// Arithmetic formats
// ----------------------------------------------------------------------------
localparam MS_SAMPLE_W       = 16;
localparam MS_NORM_BITS      = 11;
localparam MS_EXP_W          = 5;
localparam MS_QR_W           = 22;
localparam MS_QR_FRAC        = 4;
localparam MS_CORDIC_ITER    = 16;
localparam MS_CORDIC_KINV    = 39797;
localparam MS_R_W            = 16;
localparam MS_Q_W            = 16;
localparam MS_Q_FRAC         = 14;
localparam MS_RECIP_W        = 16;
localparam MS_LZ_W           = 4;
localparam MS_R_FLOOR        = 16;
localparam MS_YP_W           = 20;
localparam MS_E_W            = 24;
localparam MS_EPS_W          = 16;
localparam MS_EPS_FRAC       = 10;
localparam MS_DIFF_W         = 16;
localparam MS_DIST_W         = 20;
localparam MS_DIST_SHIFT     = 10;
localparam MS_SIG2_W         = 20;
localparam MS_SIG2_FRAC      = 4;
localparam MS_METRIC_W       = 21;
localparam MS_LLR_W          = 8;
localparam MS_LLR_FRAC       = 2;
localparam MS_LLRD_W         = 16;
localparam MS_SYM_X_W        = 5;

// Lattice scale per modulation, round(2^16 / sqrt(2 (P^2 - 1) / 3))
localparam [15:0] MS_SCALE_QPSK   = 16'd46341;
localparam [15:0] MS_SCALE_QAM16  = 16'd20724;
localparam [15:0] MS_SCALE_QAM64  = 16'd10112;
localparam [15:0] MS_SCALE_QAM256 = 16'd5026;

// Inverse squared lattice scale, for the a-priori term
localparam [7:0] MS_INVA2_QPSK    = 8'd2;
localparam [7:0] MS_INVA2_QAM16   = 8'd10;
localparam [7:0] MS_INVA2_QAM64   = 8'd42;
localparam [7:0] MS_INVA2_QAM256  = 8'd170;

// ----------------------------------------------------------------------------
// Store geometry
// ----------------------------------------------------------------------------
localparam MS_BANKS          = 8;
localparam MS_BANK_DW        = 32;
localparam MS_VEC_ROWS       = 336;
localparam MS_VEC_ROW_W      = 9;
localparam MS_CHN_ROWS       = 193;
localparam MS_CHN_ROW_W      = 8;
localparam MS_NOISE_OFFSET   = 1536;
localparam MS_DEC_PARTS      = 12;
localparam MS_QH_ROWS        = 48;
localparam MS_QH_W           = 256;
localparam MS_RREC_W         = 512;
localparam MS_RREC_WORDS     = 16;
localparam MS_YREC_WORDS     = 8;
localparam MS_CTX_TILE_BYTES = 6144;
localparam MS_CTX_YREC_OFFSET = 768;

// Wide tiles: Q^H of two parts and the R record of four parts side by side
localparam MS_QH_READ_PARTS  = 2;
localparam MS_QH_READ_W      = MS_QH_READ_PARTS * MS_QH_W;
localparam MS_RREC_PARTS     = 4;
localparam MS_RREC8_W        = MS_RREC_PARTS * MS_RREC_W;
localparam MS_RREC8_WORDS    = 64;
localparam MS_YREC8_WORDS    = 16;
localparam MS_CTX8_TILE_BYTES = 13824;
localparam MS_CTX8_YREC_OFFSET = 3072;
localparam MS_PART_PORTS     = 8;
localparam MS_PART_LAYERS    = 4;

// R record fields (bit positions in the 512-bit record, N up to 4)
localparam MS_RR_DIAG_LSB    = 0;
localparam MS_RR_OFF_LSB     = 64;
localparam MS_RR_RECIP_LSB   = 256;
localparam MS_RR_LZ_LSB      = 320;
localparam MS_RR_PERM_LSB    = 336;
localparam MS_RR_EXP_LSB     = 344;
localparam MS_RR_SIG2_LSB    = 352;
localparam MS_RR_NOISE_LSB   = 384;

// 8-layer R record fields (bit positions in the 2048-bit record, N above 4)
localparam MS_RR8_DIAG_LSB   = 0;
localparam MS_RR8_OFF_LSB    = 128;
localparam MS_RR8_OFFS       = 28;
localparam MS_RR8_RECIP_LSB  = 1024;
localparam MS_RR8_LZ_LSB     = 1152;
localparam MS_RR8_PERM_LSB   = 1184;
localparam MS_RR8_PERM_W     = 3;
localparam MS_RR8_EXP_LSB    = 1208;
localparam MS_RR8_SIG2_LSB   = 1216;
localparam MS_RR8_NOISE_LSB  = 1248;
localparam MS_RR8_USED_W     = 1280;

// Noise word fields
localparam MS_NW_SIGMA_LSB   = 0;
localparam MS_NW_SIGMA_W     = 16;
localparam MS_NW_SIGMA_FRAC  = 4;
localparam MS_NW_IMANT_LSB   = 16;
localparam MS_NW_IMANT_W     = 11;
localparam MS_NW_IEXP_LSB    = 27;
localparam MS_NW_IEXP_W      = 5;

// Side record of a vector from ms_span to ms_llr, the fields of the R record
// that the LLR stage reads
localparam MS_VSIDE_SIG2_LSB  = 0;
localparam MS_VSIDE_IMANT_LSB = MS_VSIDE_SIG2_LSB + MS_SIG2_W;
localparam MS_VSIDE_IEXP_LSB  = MS_VSIDE_IMANT_LSB + MS_NW_IMANT_W;
localparam MS_VSIDE_EXP_LSB   = MS_VSIDE_IEXP_LSB + MS_NW_IEXP_W;
localparam MS_VSIDE_PERM_LSB  = MS_VSIDE_EXP_LSB + MS_EXP_W;
localparam MS_VSIDE_PERM_W    = MS_RR8_PERM_W * MS_MAX_LAYERS;
localparam MS_VSIDE_W         = MS_VSIDE_PERM_LSB + MS_VSIDE_PERM_W;

// Output buffer
localparam MS_PACK_SLOTS     = 32;

// ----------------------------------------------------------------------------
// ms_tile: part ownership states and part numbers
// ----------------------------------------------------------------------------
localparam MS_OWN_W                = 3;
localparam [2:0] MS_OWN_FREE       = 3'd0;
// Reached at the fill pointer, or by a take in the decomposition store
localparam [2:0] MS_OWN_FILLING    = 3'd1;
localparam [2:0] MS_OWN_FULL       = 3'd2;
localparam [2:0] MS_OWN_DRAINING   = 3'd3;
// Drained while the filler still owns some of its runs
localparam [2:0] MS_OWN_DRAINED    = 3'd4;
localparam MS_PART_W               = 4;
localparam MS_QH_ADDR_W            = 6;
localparam MS_RREC_ADDR_W          = MS_SC_W;
localparam MS_BANK_SEL_W           = 3;

// Decomposition parts of one tile (1, 2 or 4, or N of a PERMUTE tile of at
// most 4 layers), and the width of a count of parts taken at once
// (sqrd_dec_fill_count) or freed at once (tile_dec_freed)
localparam MS_TILE_PARTS           = 4;
localparam MS_DEC_COUNT_W          = 3;

// ----------------------------------------------------------------------------
// ms_dma
// ----------------------------------------------------------------------------
localparam MS_DMA_BEAT_AW      = 35;
localparam MS_DMA_PAGE_BEAT_W  = 7;
localparam MS_DMA_LEN_W        = 5;
localparam MS_DMA_RUN_BEATS_W  = 9;
localparam MS_DMA_OFS_W        = 13;
localparam MS_DMA_STATS_W      = 96;
localparam MS_DMA_WQ_DEPTH     = 32;

// M of the slot, word 1 bit 10 above bits 7:4
localparam MS_DMA_M_W          = MS_D_M_W + 1;

// Read destinations
localparam [1:0] MS_DMA_DEST_DESC = 2'd0;
localparam [1:0] MS_DMA_DEST_CHN  = 2'd1;
localparam [1:0] MS_DMA_DEST_VEC  = 2'd2;

// Read tag table entry
localparam MS_DMA_TT_ADDR_LSB  = 0;
localparam MS_DMA_TT_LOW_LSB   = 35;
localparam MS_DMA_TT_HIGH_LSB  = 48;
localparam MS_DMA_TT_BASE_LSB  = 61;
localparam MS_DMA_TT_ID_LSB    = 74;
localparam MS_DMA_TT_HALF      = 76;
localparam MS_DMA_TT_DEST_LSB  = 77;
localparam MS_DMA_TT_SYM_LSB   = 79;
localparam MS_DMA_TT_YREC      = 83;
localparam MS_DMA_TT_YREC8     = 84;
localparam MS_DMA_TT_W         = 85;

// Write sources
localparam [1:0] MS_DMA_SRC_LLR   = 2'd0;
localparam [1:0] MS_DMA_SRC_SPILL = 2'd1;
localparam [1:0] MS_DMA_SRC_CMPL  = 2'd2;

// AXI4 fields
localparam MS_DMA_AXLEN_W      = 8;
localparam MS_DMA_AXSIZE_W     = 3;
localparam MS_DMA_AXBURST_W    = 2;
localparam MS_DMA_AXCACHE_W    = 4;
localparam MS_DMA_AXPROT_W     = 3;
localparam MS_DMA_RESP_W       = 2;

// Beats, bursts and pages
localparam MS_DMA_BYTE_W       = 5;
localparam MS_DMA_PAGE_W       = 12;
localparam MS_DMA_BURST_W      = 4;
localparam MS_DMA_DEST_W       = 2;
localparam MS_DMA_SRC_W        = 2;
localparam MS_DMA_ERR_CODE_W   = 3;

// ----------------------------------------------------------------------------
// ms_pack
// ----------------------------------------------------------------------------
// LLRs of a vector, at most 8 bits of each of 8 layers
localparam MS_PACK_SYMBOL_BITS = 8;
localparam MS_PACK_BITS        = MS_MAX_LAYERS * MS_PACK_SYMBOL_BITS;
localparam MS_PACK_LLR_W       = MS_PACK_BITS * MS_LLR_W;
localparam MS_PACK_BYTES_W     = 7;
localparam MS_PACK_PITCH_W     = 32;
localparam MS_PACK_COUNT_W     = 32;

// ----------------------------------------------------------------------------
// ms_top: nets between ms_regs and ms_jobq
// ----------------------------------------------------------------------------
localparam MS_TOP_RING_SIZE_W  = 4;
localparam MS_TOP_RING_IDX_W   = 16;
localparam MS_TOP_STATUS_W     = 8;

// ----------------------------------------------------------------------------
// ms_rot and ms_span
// ----------------------------------------------------------------------------
localparam MS_RR_OFF_W         = 32;
localparam MS_RR_EXP_W         = 5;
localparam MS_ROT_LAYER_W      = 3;
localparam MS_ROT_PHASE_W      = 3;
localparam MS_ROT_WORD_W       = 12;
localparam MS_ROT_PORTS_W      = MS_D_M_W + 1;
localparam MS_ROT_RECORDS      = 4;
localparam MS_ACC_W            = 36;
localparam MS_SPAN_GROUP_W     = 3;
localparam MS_SPAN_SLOT_W      = 6;
localparam MS_SPAN_RADIX_W     = 5;
localparam MS_SPAN_RANK_W      = 4;
// Launch to group 0 of the leaves, split (N up to 4 and markers) and joined
// (N above 4), and the least distance from a joined launch to the next split
// one
localparam MS_SPAN_LATENCY     = 35;
localparam MS_SPAN_LATENCY8    = 66;
localparam MS_SPAN_SPLIT_GAP   = 39;
localparam MS_SPAN_SIDE_DEPTH  = 16;
// Stages that cancel the four layers of the upper half in joined mode
localparam MS_SPAN_CROSS_LAT   = 3;
localparam MS_LEVEL_RANK_LAT   = 4;
localparam MS_LEVEL_X_LAT      = 5;
localparam MS_LEVEL_DIST_LAT   = 8;
// Issue to launch: 4-cycle slots (N up to 4 and markers) and 8-cycle slots
localparam MS_ROT_LATENCY      = 16;
localparam MS_ROT_LATENCY8     = 20;

// Layer-permutation mode: the pass of a launch, and the root candidates of a
// pass (P + 1, at most 17)
localparam MS_PASS_W           = 2;
localparam MS_ROOT_MAX         = 17;
localparam MS_ROOT_W           = 5;

// ms_llr: bits of one layer position at 256-QAM, of one leaf bus lane and of
// a vector, the symbol energy of a leaf of 2 MS_MAX_LAYERS levels, a leaf
// metric with room for the sentinel, and the 1/sigma^2 mantissa with its
// leading one
localparam MS_LLR_POS_BITS     = 8;
localparam MS_LLR_LANE_BITS    = MS_HALF_LAYERS * MS_LLR_POS_BITS;
localparam MS_LLR_BITS         = MS_MAX_LAYERS * MS_LLR_POS_BITS;
localparam MS_LLR_NX_W         = 12;
localparam MS_LLR_CAND_W       = MS_METRIC_W + 1;
localparam MS_LLR_MANT_W       = MS_NW_IMANT_W + 1;

// ----------------------------------------------------------------------------
// ms_sqrd
// ----------------------------------------------------------------------------
// Schedule: one subcarrier per interval (two above 4 layers), four step
// windows of 12 cycles that alternate between two lanes, each lane running a
// step in 24 cycles
localparam MS_SQRD_INTERVAL     = 48;
localparam MS_SQRD_OFS_W        = 6;
localparam MS_SQRD_WINDOW       = 12;
localparam MS_SQRD_LANES        = 2;
localparam MS_SQRD_LANE_WINDOW  = 24;
localparam MS_SQRD_RES_W        = 5;
localparam MS_SQRD_SLOTS        = 32;
localparam MS_SQRD_SLOT_W       = 5;
localparam MS_SQRD_AGES         = 5;
localparam MS_SQRD_CORDIC_DEPTH = 19;
localparam MS_SQRD_RECIP_DEPTH  = 9;

// Subcarrier kinds
localparam MS_SQRD_KIND_W       = 2;
localparam [1:0] MS_SQRD_BUBBLE = 2'd0;
localparam [1:0] MS_SQRD_NORMAL = 2'd1;
localparam [1:0] MS_SQRD_RELOAD = 2'd2;
localparam [1:0] MS_SQRD_MARKER = 2'd3;

// Admission and channel reads: word offset of a subcarrier in its half, its
// words (N times M), the index of a read, a port, and a step or column
localparam MS_SQRD_BASE_W       = 11;
localparam MS_SQRD_WORDS_W      = 8;
localparam MS_SQRD_READ_W       = 4;
localparam MS_SQRD_PORT_W       = 4;
localparam MS_SQRD_K_W          = 3;
localparam MS_SQRD_PERM_W       = MS_MAX_LAYERS * MS_SQRD_K_W;

// Working row: H entries of 8 layers, then Q entries of 16 ports
localparam MS_SQRD_ROW_WORDS    = 48;
localparam MS_SQRD_ROW_W        = 1056;
localparam MS_SQRD_Q_WORD0      = 16;
localparam MS_SQRD_Q_ONE        = 262144;
localparam MS_SQRD_PHASE_LANES  = 24;
localparam MS_SQRD_GIVENS_LANES = 47;
localparam MS_SQRD_NU_W         = 32;
localparam MS_SQRD_NUS_W        = 256;

// Tree of one step: 16 Givens slots in five rounds
localparam MS_SQRD_TREE_SLOTS   = 16;
localparam MS_SQRD_TREE_W       = 4;

// List RAM of a lane: 8 subcarriers of 16 remainders
localparam MS_SQRD_LIST_DEPTH   = 128;
localparam MS_SQRD_LIST_AW      = 7;

// Result buffer row: Q^H row in 511:0, R entries by column in 767:512
localparam MS_SQRD_RBUF_DEPTH   = 256;
localparam MS_SQRD_RBUF_AW      = 8;
localparam MS_SQRD_RBUF_W       = 768;
localparam MS_SQRD_RENT_LSB     = 512;

// Step task word, and the lane windows that a lane books ahead
localparam MS_SQRD_T_VALID      = 0;
localparam MS_SQRD_T_SLOT_LSB   = 1;
localparam MS_SQRD_T_K_LSB      = 6;
localparam MS_SQRD_T_M_LSB      = 9;
localparam MS_SQRD_T_C_LSB      = 14;
localparam MS_SQRD_T_LAST       = 17;
localparam MS_SQRD_T_PAR        = 18;
localparam MS_SQRD_T_LIST_LSB   = 19;
localparam MS_SQRD_T_SIGMA_LSB  = 22;
localparam MS_SQRD_TASK_W       = 44;
localparam MS_SQRD_TASK_AW      = 6;

// Noise word of the output
localparam MS_SQRD_NOISE_W      = 32;

// ----------------------------------------------------------------------------
// ms_sqrd: normalized inputs
// ----------------------------------------------------------------------------
// A normalized part can round up to +4096, so it needs 14 bits with sign
localparam MS_SQRD_HNORM_W      = 14;
localparam MS_SQRD_HNORM_ROWS_W = 3584;
