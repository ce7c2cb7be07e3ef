/* ========================================================================== */
/* ms_regs.h : muleshoe-lsd registers and memory records                      */
/* ========================================================================== */

#ifndef MS_REGS_H
#define MS_REGS_H

/* -------------------------------------------------------------------------- */
/* Identification                                                             */
/* -------------------------------------------------------------------------- */
#define MS_ID_VALUE              0x4D534C44u
#define MS_VERSION               0x0104

/* -------------------------------------------------------------------------- */
/* Register map (byte offsets)                                                */
/* -------------------------------------------------------------------------- */
#define MS_REG_ID                0x000
#define MS_REG_BUILD             0x004
#define MS_REG_IRQ_STATUS        0x010
#define MS_REG_IRQ_ENABLE        0x014
#define MS_REG_ERR_INFO          0x020
#define MS_REG_ERR_ADDR_LO       0x024
#define MS_REG_ERR_ADDR_HI       0x028
#define MS_REG_ERR_CLEAR         0x02C
#define MS_REG_RING0             0x100
#define MS_REG_RING_STRIDE       0x040
#define MS_REG_SLOT0             0x400
#define MS_REG_SLOT_STRIDE       0x080

/* -------------------------------------------------------------------------- */
/* Ring registers (offsets from the ring base)                                */
/* -------------------------------------------------------------------------- */
#define MS_RR_BASE_LO            0x00
#define MS_RR_BASE_HI            0x04
#define MS_RR_SIZE               0x08
#define MS_RR_CMPL_LO            0x0C
#define MS_RR_CMPL_HI            0x10
#define MS_RR_PROD               0x14
#define MS_RR_FETCH              0x18
#define MS_RR_DONE               0x1C
#define MS_RR_CTRL               0x20
#define MS_RR_STATUS             0x24

/* -------------------------------------------------------------------------- */
/* Ring control and status bits                                               */
/* -------------------------------------------------------------------------- */
#define MS_RC_ENABLE             0
#define MS_RC_ABORT              1
#define MS_RC_WEIGHT_LSB         8
#define MS_RC_WEIGHT_W           4
#define MS_RS_ENABLED            0
#define MS_RS_ABORTING           1
#define MS_RS_HALTED             2
#define MS_RS_BUSY               3

/* -------------------------------------------------------------------------- */
/* Slot registers (offsets from the slot base)                                */
/* -------------------------------------------------------------------------- */
#define MS_SR_STATUS             0x40
#define MS_SR_INDEX              0x44

/* -------------------------------------------------------------------------- */
/* Interrupt status bits                                                      */
/* -------------------------------------------------------------------------- */
#define MS_IRQ_DONE_LSB          0
#define MS_IRQ_ABORT_LSB         4
#define MS_IRQ_HALT_LSB          8
#define MS_IRQ_ERROR             12
#define MS_IRQ_W                 13

/* -------------------------------------------------------------------------- */
/* Descriptor (bit positions in the 512-bit descriptor)                       */
/* -------------------------------------------------------------------------- */
#define MS_DESC_WORDS            16
#define MS_D_RB_START_LSB        0
#define MS_D_RB_START_W          9
#define MS_D_RB_COUNT_LSB        16
#define MS_D_RB_COUNT_W          9
#define MS_D_N_LSB               32
#define MS_D_N_W                 4
#define MS_D_M_LSB               36
#define MS_D_M_W                 4
#define MS_D_M_HI                42
#define MS_D_MOD_LSB             40
#define MS_D_MOD_W               2
#define MS_D_CLIP_LSB            48
#define MS_D_CLIP_W              8
#define MS_D_FLAG_IRQ            56
#define MS_D_FLAG_FENCE          57
#define MS_D_FLAG_SPILL          58
#define MS_D_FLAG_RELOAD         59
#define MS_D_FLAG_APRIORI        60
#define MS_D_FLAG_STREAM         61
#define MS_D_FLAG_PERMUTE        62
#define MS_D_SPAN_LSB            64
#define MS_D_SPAN_W              8
#define MS_D_SPAN_HI_LSB         448
#define MS_D_COOKIE_LSB          128
#define MS_D_Y_LO_LSB            160
#define MS_D_LLR_LO_LSB          192
#define MS_D_H_LO_LSB            224
#define MS_D_NOISE_LO_LSB        256
#define MS_D_CTX_LO_LSB          288
#define MS_D_Y_HI_LSB            320
#define MS_D_LLR_HI_LSB          328
#define MS_D_H_HI_LSB            336
#define MS_D_NOISE_HI_LSB        344
#define MS_D_CTX_HI_LSB          352
#define MS_D_Y_PITCH_LSB         384
#define MS_D_LLR_PITCH_LSB       416

/* -------------------------------------------------------------------------- */
/* Modulation codes                                                           */
/* -------------------------------------------------------------------------- */
#define MS_MOD_QPSK              0
#define MS_MOD_QAM16             1
#define MS_MOD_QAM64             2
#define MS_MOD_QAM256            3

/* -------------------------------------------------------------------------- */
/* Completion record (bit positions in the 256-bit record)                    */
/* -------------------------------------------------------------------------- */
#define MS_CMPL_W                256
#define MS_C_COOKIE_LSB          0
#define MS_C_STATUS_LSB          32
#define MS_C_RING_LSB            40
#define MS_C_SLOT_LSB            42
#define MS_C_INDEX_LSB           48
#define MS_C_VECTORS_LSB         64
#define MS_C_CLIPPED_LSB         96
#define MS_C_MISSING_LSB         128
#define MS_C_ERR_LO_LSB          160
#define MS_C_ERR_HI_LSB          192
#define MS_C_ERR_RESP_LSB        200

/* -------------------------------------------------------------------------- */
/* Completion status codes                                                    */
/* -------------------------------------------------------------------------- */
#define MS_ST_OK                 0
#define MS_ST_INVALID            1
#define MS_ST_ABORTED            2
#define MS_ST_RD_ERR             3
#define MS_ST_WR_ERR             4
#define MS_ST_FRAME_ERR          5

/* -------------------------------------------------------------------------- */
/* Error log codes                                                            */
/* -------------------------------------------------------------------------- */
#define MS_ERR_NONE              0
#define MS_ERR_READ              1
#define MS_ERR_WRITE             2
#define MS_ERR_FRAME             3
#define MS_ERR_FETCH             4
#define MS_ERR_CMPL              5

/* ERR_INFO field widths */
#define MS_ERR_CODE_W            3
#define MS_ERR_COUNT_W           16

/* ERR_CLEAR fields: write the COUNT read from ERR_INFO to bits 31:16 */
#define MS_ERR_CLEAR_BIT         0
#define MS_ERR_CLEAR_COUNT_LSB   16

/* -------------------------------------------------------------------------- */
/* Context R record (bit positions in the 512-bit record)                     */
/* -------------------------------------------------------------------------- */
#define MS_RREC_WORDS            16
#define MS_YREC_WORDS            8
#define MS_CTX_TILE_BYTES        6144
#define MS_CTX_YREC_OFFSET       768
#define MS_RR_DIAG_LSB           0
#define MS_RR_OFF_LSB            64
#define MS_RR_RECIP_LSB          256
#define MS_RR_LZ_LSB             320
#define MS_RR_PERM_LSB           336
#define MS_RR_EXP_LSB            344
#define MS_RR_SIG2_LSB           352
#define MS_RR_NOISE_LSB          384
#define MS_RR_OFF_W              32
#define MS_RR_EXP_W              5

/* -------------------------------------------------------------------------- */
/* Context of N above 4 (bit positions in the 2048-bit 8-layer R record)      */
/* -------------------------------------------------------------------------- */
#define MS_RREC8_WORDS           64
#define MS_YREC8_WORDS           16
#define MS_CTX8_TILE_BYTES       13824
#define MS_CTX8_YREC_OFFSET      3072
#define MS_RR8_DIAG_LSB          0
#define MS_RR8_OFF_LSB           128
#define MS_RR8_RECIP_LSB         1024
#define MS_RR8_LZ_LSB            1152
#define MS_RR8_PERM_LSB          1184
#define MS_RR8_PERM_W            3
#define MS_RR8_EXP_LSB           1208
#define MS_RR8_SIG2_LSB          1216
#define MS_RR8_NOISE_LSB         1248

/* -------------------------------------------------------------------------- */
/* Noise word fields                                                          */
/* -------------------------------------------------------------------------- */
#define MS_NW_SIGMA_LSB          0
#define MS_NW_SIGMA_W            16
#define MS_NW_SIGMA_FRAC         4
#define MS_NW_IMANT_LSB          16
#define MS_NW_IMANT_W            11
#define MS_NW_IEXP_LSB           27
#define MS_NW_IEXP_W             5

#endif /* MS_REGS_H */
