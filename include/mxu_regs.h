/* Abiul-MXU control and status registers, reached with the CSRR and CSRW micro-ops. */
#ifndef MXU_REGS_H
#define MXU_REGS_H

/* CSR NUMBERS */
#define MXU_CSR_ID         0x000u
#define MXU_CSR_CFG        0x001u
#define MXU_CSR_FFLAGS     0x002u
#define MXU_CSR_RESTART    0x003u
#define MXU_CSR_FAULT_INFO 0x004u
#define MXU_CSR_STATUS     0x005u

/* ID (read-only) */
#define MXU_ID_VERSION_SHIFT 0u
#define MXU_ID_VERSION_MASK  0x000000FFu
#define MXU_ID_ROWS_SHIFT    8u
#define MXU_ID_ROWS_MASK     0x0000FF00u
#define MXU_ID_COLS_SHIFT    16u
#define MXU_ID_COLS_MASK     0x00FF0000u
#define MXU_ID_LANES_SHIFT   24u
#define MXU_ID_LANES_MASK    0xFF000000u
#define MXU_ID_VERSION       0x10u
#define MXU_ID_FULL_SIZE     0x04101010u

/* CFG */
#define MXU_CFG_GATE_EN (1u << 0)
#define MXU_CFG_RESET   0x00000000u

/* FFLAGS, sticky, cleared by writing zero */
#define MXU_FFLAGS_NX    (1u << 0)
#define MXU_FFLAGS_OF    (1u << 1)
#define MXU_FFLAGS_NV    (1u << 2)
#define MXU_FFLAGS_MASK  0x00000007u
#define MXU_FFLAGS_RESET 0x00000000u

/* RESTART (read-only) */
#define MXU_RESTART_ROW_MASK 0x0000000Fu
#define MXU_RESTART_RESET    0x00000000u

/* FAULT_INFO (read-only), the op of the last trap */
#define MXU_FAULT_INFO_ID_SHIFT    0u
#define MXU_FAULT_INFO_ID_MASK     0x000000FFu
#define MXU_FAULT_INFO_TILE_SHIFT  8u
#define MXU_FAULT_INFO_TILE_MASK   0x00000F00u
#define MXU_FAULT_INFO_WRITE       (1u << 12)
#define MXU_FAULT_INFO_VALID       (1u << 13)
#define MXU_FAULT_INFO_CAUSE_SHIFT 16u
#define MXU_FAULT_INFO_CAUSE_MASK  0x000F0000u
#define MXU_FAULT_INFO_RESET       0x00000000u

/* STATUS (read-only), sampled when the CSRR issues */
#define MXU_STATUS_COUNT_SHIFT 0u
#define MXU_STATUS_COUNT_MASK  0x0000000Fu
#define MXU_STATUS_BUSY        (1u << 4)
#define MXU_STATUS_FREEZE      (1u << 5)
#define MXU_STATUS_RESET       0x00000000u

#endif
