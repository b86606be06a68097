/* Eichstatt-VPU vector CSRs */
#ifndef EV_VPU_CSR_H
#define EV_VPU_CSR_H

/* CSR numbers */
#define EV_CSR_VSTART 0x008u
#define EV_CSR_VL 0xC20u
#define EV_CSR_VTYPE 0xC21u
#define EV_CSR_VLENB 0xC22u

/* vstart: element index, read-write */
#define EV_VSTART_MASK 0x1FFull
#define EV_VSTART_RESET 0x0ull

/* vl: vector length, read-only */
#define EV_VL_MASK 0x3FFull
#define EV_VL_RESET 0x0ull

/* vtype fields, read-only */
#define EV_VTYPE_VLMUL_SHIFT 0
#define EV_VTYPE_VLMUL_MASK (0x7ull << EV_VTYPE_VLMUL_SHIFT)
#define EV_VTYPE_VSEW_SHIFT 3
#define EV_VTYPE_VSEW_MASK (0x7ull << EV_VTYPE_VSEW_SHIFT)
#define EV_VTYPE_VTA_SHIFT 6
#define EV_VTYPE_VTA (1ull << EV_VTYPE_VTA_SHIFT)
#define EV_VTYPE_VMA_SHIFT 7
#define EV_VTYPE_VMA (1ull << EV_VTYPE_VMA_SHIFT)
#define EV_VTYPE_VILL_SHIFT 63
#define EV_VTYPE_VILL (1ull << EV_VTYPE_VILL_SHIFT)
#define EV_VTYPE_RESET EV_VTYPE_VILL

/* vlenb: bytes per vector register, read-only */
#define EV_VLENB 64u

/* geometry */
#define EV_VLEN 512u
#define EV_ELEN 64u

#endif /* EV_VPU_CSR_H */
