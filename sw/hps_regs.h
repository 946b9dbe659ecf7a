#ifndef HPS_REGS_H
#define HPS_REGS_H

/* REGISTER OFFSETS */
#define HPS_ID                0x000u
#define HPS_STATUS            0x004u
#define HPS_IRQ_STATUS        0x008u
#define HPS_IRQ_ENABLE        0x00Cu
#define HPS_SLOT              0x010u
#define HPS_SLOT_LOAD         0x014u
#define HPS_EPOCH             0x018u
#define HPS_COMMIT            0x01Cu
#define HPS_ABORT             0x020u
#define HPS_GAIN              0x024u
#define HPS_LLR_DROP_COUNT    0x028u
#define HPS_OVERRUN_COUNT     0x02Cu
#define HPS_LATE_COUNT        0x030u
#define HPS_SEQUENCE          0x034u
#define HPS_TABLE_FULL_COUNT  0x038u
#define HPS_HITS_DROPPED_COUNT 0x03Cu
#define HPS_GEN_DESC(word)    (0x100u + 4u * (word))
#define HPS_GEN_PUSH          0x120u
#define HPS_SRCH_DESC(word)   (0x140u + 4u * (word))
#define HPS_SRCH_PUSH         0x170u
#define HPS_UCI_PAYLOAD(word) (0x200u + 4u * (word))
#define HPS_SHADOW_UE(ue)     (0x400u + 0x20u * (ue))
#define HPS_ACTIVE_UE(ue)     (0x600u + 0x20u * (ue))
#define HPS_SHADOW_STOP(al, bin, point) (0x800u + 0x40u * (al) + 0x10u * (bin) + 4u * (point))
#define HPS_ACTIVE_STOP(al, bin, point) (0xA00u + 0x40u * (al) + 0x10u * (bin) + 4u * (point))

#define HPS_GEN_DESC_WORDS    8u
#define HPS_SRCH_DESC_WORDS   12u
#define HPS_UE_COUNT          8u
#define HPS_UE_WORDS          6u
#define HPS_QUEUE_DEPTH       64u
#define HPS_STOP_AL_CODES     5u
#define HPS_STOP_K_BINS       4u
#define HPS_STOP_POINTS       3u

/* UCI SIZES */
#define HPS_UCI_A_MIN               12u
#define HPS_UCI_A_MAX               1706u
#define HPS_UCI_N_MAX               1024u
#define HPS_UCI_K_MAX               1023u
#define HPS_UCI_E_MIN               18u
#define HPS_UCI_E_MAX               8192u
#define HPS_UCI_PAYLOAD_BITS        1728u
#define HPS_UCI_PAYLOAD_WORDS       54u
#define HPS_UCI_PAYLOAD_ENTRIES     8u

/* RESET AND FIXED VALUES */
#define HPS_ID_VALUE          0x48505301u
#define HPS_GAIN_RESET        0x00F8u

/* STATUS */
#define HPS_STATUS_GEN_COUNT_SHIFT        0u
#define HPS_STATUS_GEN_COUNT_MASK         0x0000007Fu
#define HPS_STATUS_SRCH_COUNT_SHIFT       8u
#define HPS_STATUS_SRCH_COUNT_MASK        0x00007F00u
#define HPS_STATUS_COMMIT_ARMED           (1u << 16)
#define HPS_STATUS_SLOT_LOADED            (1u << 17)
#define HPS_STATUS_SLOT_LOAD_ARMED        (1u << 18)

/* IRQ_STATUS and IRQ_ENABLE */
#define HPS_IRQ_PUSH_FULL                 (1u << 0)
#define HPS_IRQ_LLR_DROP                  (1u << 1)
#define HPS_IRQ_LATE_COMMIT               (1u << 2)
#define HPS_IRQ_OVERRUN                   (1u << 3)
#define HPS_IRQ_ADDR_ERROR                (1u << 4)
#define HPS_IRQ_TABLE_FULL                (1u << 5)
#define HPS_IRQ_HITS_DROPPED              (1u << 6)
#define HPS_IRQ_ALL                       0x0000007Fu

/* SLOT, SLOT_LOAD, EPOCH, COMMIT, ABORT, GAIN */
#define HPS_SLOT_VALUE_MASK               0x0000FFFFu
#define HPS_SLOT_LOAD_VALUE_MASK          0x0000FFFFu
#define HPS_SLOT_LOAD_ARM                 (1u << 31)
#define HPS_EPOCH_MASK                    0x0000FFFFu
#define HPS_COMMIT_TARGET_MASK            0x0000FFFFu
#define HPS_COMMIT_ARMED                  (1u << 31)
#define HPS_ABORT_SLOT_MASK               0x0000FFFFu
#define HPS_GAIN_MASK                     0x0000FFFFu

/* SEQUENCE */
#define HPS_SEQUENCE_GEN_SHIFT            0u
#define HPS_SEQUENCE_GEN_MASK             0x000000FFu
#define HPS_SEQUENCE_SRCH_SHIFT           8u
#define HPS_SEQUENCE_SRCH_MASK            0x0000FF00u

/* UE RECORD WORDS */
#define HPS_UE_CTRL                       0x00u
#define HPS_UE_NRNTI                      0x04u
#define HPS_UE_RNTI01                     0x08u
#define HPS_UE_RNTI23                     0x0Cu
#define HPS_UE_SIZES                      0x10u
#define HPS_UE_UCI                        0x14u

#define HPS_UE_CTRL_VALID                 (1u << 0)
#define HPS_UE_CTRL_RNTI_VALID_SHIFT      4u
#define HPS_UE_CTRL_RNTI_VALID_MASK       0x000000F0u
#define HPS_UE_CTRL_N_ID_SHIFT            16u
#define HPS_UE_CTRL_N_ID_MASK             0x03FF0000u
#define HPS_UE_NRNTI_MASK                 0x0000FFFFu
#define HPS_UE_RNTI_LO_SHIFT              0u
#define HPS_UE_RNTI_LO_MASK               0x0000FFFFu
#define HPS_UE_RNTI_HI_SHIFT              16u
#define HPS_UE_RNTI_HI_MASK               0xFFFF0000u
#define HPS_UE_SIZE0_SHIFT                0u
#define HPS_UE_SIZE0_MASK                 0x000000FFu
#define HPS_UE_SIZE1_SHIFT                8u
#define HPS_UE_SIZE1_MASK                 0x0000FF00u
#define HPS_UE_UCI_RNTI_SHIFT             0u
#define HPS_UE_UCI_RNTI_MASK              0x0000FFFFu
#define HPS_UE_UCI_NID_SHIFT              16u
#define HPS_UE_UCI_NID_MASK               0x03FF0000u

/* METRIC-STOP THRESHOLDS: al is the AL code, point the checkpoint */
#define HPS_STOP_THRESHOLD_MASK           0x0000FFFFu
#define HPS_STOP_OFF                      0xFFFFu
#define HPS_STOP_K_BIN(k)                 (((k) >= 64u) + ((k) >= 96u) + ((k) >= 128u))

/* GENERATE DESCRIPTOR: words 0 to 4 hold the payload, a_0 at bit A - 1 */
#define HPS_GEN_PAYLOAD_WORDS             5u
#define HPS_GEN_W5_SLOT_SHIFT             0u
#define HPS_GEN_W5_SLOT_MASK              0x0000FFFFu
#define HPS_GEN_W5_A_SHIFT                16u
#define HPS_GEN_W5_A_MASK                 0x00FF0000u
#define HPS_GEN_W6_RNTI_SHIFT             0u
#define HPS_GEN_W6_RNTI_MASK              0x0000FFFFu
#define HPS_GEN_W6_UE_SHIFT               16u
#define HPS_GEN_W6_UE_MASK                0x00070000u
#define HPS_GEN_W6_AL_SHIFT               19u
#define HPS_GEN_W6_AL_MASK                0x00380000u
#define HPS_GEN_W6_CCE_SHIFT              22u
#define HPS_GEN_W6_CCE_MASK               0x1FC00000u
#define HPS_GEN_W7_SNR_SHIFT              0u
#define HPS_GEN_W7_SNR_MASK               0x0000FFFFu
#define HPS_GEN_W7_NOISE_OFF              (1u << 16)
#define HPS_GEN_W7_LOOPBACK               (1u << 17)
#define HPS_GEN_W7_SYM_OUT                (1u << 18)
#define HPS_GEN_W7_KIND_SHIFT             30u
#define HPS_GEN_W7_KIND_MASK              0xC0000000u
#define HPS_GEN_W7_KIND_UCI               (1u << 31)
#define HPS_GEN_W7_KIND_PBCH              (1u << 30)

/* KIND values, GEN_DESC7[31:30], SRCH_DESC0[31:30] and report header 62:61; 3 is refused */
#define HPS_KIND_PDCCH                    0u
#define HPS_KIND_PBCH                     1u
#define HPS_KIND_UCI                      2u

/* GENERATE DESCRIPTOR, UCI FORM: the payload is staged in UCI_PAYLOAD, a_0 at bit A - 1 */
#define HPS_UGEN_W5_SLOT_SHIFT            0u
#define HPS_UGEN_W5_SLOT_MASK             0x0000FFFFu
#define HPS_UGEN_W5_A_SHIFT               16u
#define HPS_UGEN_W5_A_MASK                0x07FF0000u
#define HPS_UGEN_W6_E_SHIFT               0u
#define HPS_UGEN_W6_E_MASK                0x00003FFFu
#define HPS_UGEN_W6_UE_SHIFT              16u
#define HPS_UGEN_W6_UE_MASK               0x00070000u
#define HPS_UGEN_W6_LLR_WORD_SHIFT        19u
#define HPS_UGEN_W6_LLR_WORD_MASK         0x3FF80000u

/* GENERATE DESCRIPTOR, PBCH FORM: the MIB in word 0, a_0 at bit 23 */
#define HPS_BGEN_W0_MIB_SHIFT             0u
#define HPS_BGEN_W0_MIB_MASK              0x00FFFFFFu
#define HPS_BGEN_W5_SLOT_SHIFT            0u
#define HPS_BGEN_W5_SLOT_MASK             0x0000FFFFu
#define HPS_BGEN_W5_SFN4_SHIFT            16u
#define HPS_BGEN_W5_SFN4_MASK             0x000F0000u
#define HPS_BGEN_W5_HRF                   (1u << 20)
#define HPS_BGEN_W5_SSB_SHIFT             21u
#define HPS_BGEN_W5_SSB_MASK              0x07E00000u
#define HPS_BGEN_W5_KSSB                  (1u << 27)
#define HPS_BGEN_W5_LMAX_SHIFT            28u
#define HPS_BGEN_W5_LMAX_MASK             0x30000000u
#define HPS_BGEN_W6_CELL_SHIFT            0u
#define HPS_BGEN_W6_CELL_MASK             0x000003FFu
#define HPS_BGEN_W6_LLR_WORD_SHIFT        19u
#define HPS_BGEN_W6_LLR_WORD_MASK         0x3FF80000u

/* L_max codes of the PBCH forms */
#define HPS_LMAX_4                        0u
#define HPS_LMAX_8                        1u
#define HPS_LMAX_64                       2u

/* SEARCH DESCRIPTOR: start i of AL code c in byte (i mod 4) of word 2 + 2c + i / 4 */
#define HPS_SRCH_W0_SLOT_SHIFT            0u
#define HPS_SRCH_W0_SLOT_MASK             0x0000FFFFu
#define HPS_SRCH_W0_UE_SHIFT              16u
#define HPS_SRCH_W0_UE_MASK               0x00070000u
#define HPS_SRCH_W1_COUNT_SHIFT(al_code)  (4u * (al_code))
#define HPS_SRCH_W1_COUNT_MASK            0x0000000Fu
#define HPS_SRCH_CCE_WORD(al_code, start) (2u + 2u * (al_code) + (start) / 4u)
#define HPS_SRCH_CCE_SHIFT(start)         (8u * ((start) % 4u))
#define HPS_SRCH_CCE_MASK                 0x0000007Fu
#define HPS_SRCH_STARTS_PER_AL            8u
#define HPS_SRCH_W0_KIND_SHIFT            30u
#define HPS_SRCH_W0_KIND_MASK             0xC0000000u
#define HPS_SRCH_W0_KIND_UCI              (1u << 31)
#define HPS_SRCH_W0_KIND_PBCH             (1u << 30)

/* SEARCH DESCRIPTOR, UCI DECODE FORM */
#define HPS_UDEC_W1_A_SHIFT               0u
#define HPS_UDEC_W1_A_MASK                0x000007FFu
#define HPS_UDEC_W1_E_SHIFT               16u
#define HPS_UDEC_W1_E_MASK                0x3FFF0000u
#define HPS_UDEC_W2_LLR_WORD_SHIFT        0u
#define HPS_UDEC_W2_LLR_WORD_MASK         0x000007FFu

/* SEARCH DESCRIPTOR, PBCH DECODE FORM */
#define HPS_BDEC_W1_CELL_SHIFT            0u
#define HPS_BDEC_W1_CELL_MASK             0x000003FFu
#define HPS_BDEC_W1_LMAX_SHIFT            12u
#define HPS_BDEC_W1_LMAX_MASK             0x00003000u
#define HPS_BDEC_W1_MASK_SHIFT            16u
#define HPS_BDEC_W1_MASK_MASK             0x00FF0000u
#define HPS_BDEC_W2_LLR_WORD_SHIFT        0u
#define HPS_BDEC_W2_LLR_WORD_MASK         0x000007FFu

/* REPORT HEADER, beat 0 */
#define HPS_RPT_KIND_SHIFT                61u
#define HPS_RPT_KIND_MASK                 0x6000000000000000ull
#define HPS_RPT_KIND_UCI                  (1ull << 62)
#define HPS_RPT_KIND_PBCH                 (1ull << 61)

/* UCI GENERATE REPORT, beat 1 */
#define HPS_RPT_UGEN_SYMBOLS_SHIFT        0u
#define HPS_RPT_UGEN_SYMBOLS_MASK         0x000000000000FFFFull
#define HPS_RPT_UGEN_A_SHIFT              16u
#define HPS_RPT_UGEN_A_MASK               0x0000000007FF0000ull
#define HPS_RPT_UGEN_E_SHIFT              27u
#define HPS_RPT_UGEN_E_MASK               0x000001FFF8000000ull
#define HPS_RPT_UGEN_LLR_WORD_SHIFT       41u
#define HPS_RPT_UGEN_LLR_WORD_MASK        0x000FFE0000000000ull

/* UCI DECODE REPORT, beat 1, then beat 2 when OK, then ceil(A / 64) payload beats */
#define HPS_RPT_UDEC_A_SHIFT              0u
#define HPS_RPT_UDEC_A_MASK               0x00000000000007FFull
#define HPS_RPT_UDEC_E_SHIFT              11u
#define HPS_RPT_UDEC_E_MASK               0x0000000001FFF800ull
#define HPS_RPT_UDEC_LLR_WORD_SHIFT       25u
#define HPS_RPT_UDEC_LLR_WORD_MASK        0x0000000FFE000000ull
#define HPS_RPT_UDEC_TWO_BLOCKS           (1ull << 36)
#define HPS_RPT_UDEC_PASS0                (1ull << 37)
#define HPS_RPT_UDEC_PASS1                (1ull << 38)
#define HPS_RPT_UDEC_MISSING0             (1ull << 39)
#define HPS_RPT_UDEC_MISSING1             (1ull << 40)
#define HPS_RPT_UDEC_METRIC0_SHIFT        0u
#define HPS_RPT_UDEC_METRIC0_MASK         0x000000000000FFFFull
#define HPS_RPT_UDEC_CYCLES0_SHIFT        16u
#define HPS_RPT_UDEC_CYCLES0_MASK         0x00000000FFFF0000ull
#define HPS_RPT_UDEC_METRIC1_SHIFT        32u
#define HPS_RPT_UDEC_METRIC1_MASK         0x0000FFFF00000000ull
#define HPS_RPT_UDEC_CYCLES1_SHIFT        48u
#define HPS_RPT_UDEC_CYCLES1_MASK         0xFFFF000000000000ull

/* PBCH GENERATE REPORT, beat 1 */
#define HPS_RPT_BGEN_SYMBOLS_SHIFT        0u
#define HPS_RPT_BGEN_SYMBOLS_MASK         0x000000000000FFFFull
#define HPS_RPT_BGEN_CELL_SHIFT           16u
#define HPS_RPT_BGEN_CELL_MASK            0x0000000003FF0000ull
#define HPS_RPT_BGEN_LMAX_SHIFT           26u
#define HPS_RPT_BGEN_LMAX_MASK            0x000000000C000000ull
#define HPS_RPT_BGEN_SSB_SHIFT            28u
#define HPS_RPT_BGEN_SSB_MASK             0x00000003F0000000ull
#define HPS_RPT_BGEN_LLR_WORD_SHIFT       34u
#define HPS_RPT_BGEN_LLR_WORD_MASK        0x00001FFC00000000ull

/* PBCH DECODE REPORT, beat 1, then beat 2 when OK */
#define HPS_RPT_BDEC_CELL_SHIFT           0u
#define HPS_RPT_BDEC_CELL_MASK            0x00000000000003FFull
#define HPS_RPT_BDEC_LMAX_SHIFT           10u
#define HPS_RPT_BDEC_LMAX_MASK            0x0000000000000C00ull
#define HPS_RPT_BDEC_MASK_SHIFT           12u
#define HPS_RPT_BDEC_MASK_MASK            0x00000000000FF000ull
#define HPS_RPT_BDEC_LLR_WORD_SHIFT       20u
#define HPS_RPT_BDEC_LLR_WORD_MASK        0x000000007FF00000ull
#define HPS_RPT_BDEC_PASS                 (1ull << 31)
#define HPS_RPT_BDEC_NU_SHIFT             32u
#define HPS_RPT_BDEC_NU_MASK              0x0000000700000000ull
#define HPS_RPT_BDEC_PASSED_SHIFT         35u
#define HPS_RPT_BDEC_PASSED_MASK          0x0000007800000000ull
#define HPS_RPT_BDEC_MISSING              (1ull << 39)
#define HPS_RPT_BDEC_METRIC_SHIFT         0u
#define HPS_RPT_BDEC_METRIC_MASK          0x000000000000FFFFull
#define HPS_RPT_BDEC_CYCLES_SHIFT         16u
#define HPS_RPT_BDEC_CYCLES_MASK          0x00000000FFFF0000ull
#define HPS_RPT_BDEC_PAYLOAD_SHIFT        32u
#define HPS_RPT_BDEC_PAYLOAD_MASK         0xFFFFFFFF00000000ull

#endif
