/* Keady-VPU CSRs */
#ifndef KDY_VPU_CSR_H
#define KDY_VPU_CSR_H

/* CSR numbers */
#define KDY_CSR_VSTART 0x008u
#define KDY_CSR_VXSAT  0x009u
#define KDY_CSR_VXRM   0x00Au
#define KDY_CSR_VCSR   0x00Fu
#define KDY_CSR_VL     0xC20u
#define KDY_CSR_VTYPE  0xC21u
#define KDY_CSR_VLENB  0xC22u
#define KDY_CSR_KDYPF  0x7C0u

/* Geometry */
#define KDY_VLEN  256u
#define KDY_ELEN  64u
#define KDY_VLENB 32u

/* vstart */
#define KDY_VSTART_MASK 0xFFull

/* vtype fields */
#define KDY_VTYPE_VLMUL_SHIFT 0
#define KDY_VTYPE_VLMUL_MASK  (0x7ull << KDY_VTYPE_VLMUL_SHIFT)
#define KDY_VTYPE_VSEW_SHIFT  3
#define KDY_VTYPE_VSEW_MASK   (0x7ull << KDY_VTYPE_VSEW_SHIFT)
#define KDY_VTYPE_VTA_SHIFT   6
#define KDY_VTYPE_VTA         (1ull << KDY_VTYPE_VTA_SHIFT)
#define KDY_VTYPE_VMA_SHIFT   7
#define KDY_VTYPE_VMA         (1ull << KDY_VTYPE_VMA_SHIFT)
#define KDY_VTYPE_VILL_SHIFT  63
#define KDY_VTYPE_VILL        (1ull << KDY_VTYPE_VILL_SHIFT)

/* vsew codes */
#define KDY_VSEW_8  0u
#define KDY_VSEW_16 1u
#define KDY_VSEW_32 2u
#define KDY_VSEW_64 3u

/* vlmul codes */
#define KDY_VLMUL_1  0u
#define KDY_VLMUL_2  1u
#define KDY_VLMUL_4  2u
#define KDY_VLMUL_8  3u
#define KDY_VLMUL_F8 5u
#define KDY_VLMUL_F4 6u
#define KDY_VLMUL_F2 7u

/* Build a vtype value */
#define KDY_VTYPE(vma, vta, vsew, vlmul)                                 \
  ((((unsigned long long)(vma) & 1u) << KDY_VTYPE_VMA_SHIFT) |           \
   (((unsigned long long)(vta) & 1u) << KDY_VTYPE_VTA_SHIFT) |           \
   (((unsigned long long)(vsew) & 7u) << KDY_VTYPE_VSEW_SHIFT) |         \
   (((unsigned long long)(vlmul) & 7u) << KDY_VTYPE_VLMUL_SHIFT))

/* vxsat, vxrm and vcsr fields */
#define KDY_VXSAT_MASK      0x1u
#define KDY_VXRM_MASK       0x3u
#define KDY_VCSR_VXSAT_SHIFT 0
#define KDY_VCSR_VXSAT      (1u << KDY_VCSR_VXSAT_SHIFT)
#define KDY_VCSR_VXRM_SHIFT 1
#define KDY_VCSR_VXRM_MASK  (0x3u << KDY_VCSR_VXRM_SHIFT)

/* vxrm modes */
#define KDY_VXRM_RNU 0u
#define KDY_VXRM_RNE 1u
#define KDY_VXRM_RDN 2u
#define KDY_VXRM_ROD 3u

/* kdypf fields */
#define KDY_KDYPF_EN_SHIFT   0
#define KDY_KDYPF_EN         (1ull << KDY_KDYPF_EN_SHIFT)
#define KDY_KDYPF_DIST_SHIFT 1
#define KDY_KDYPF_DIST_MASK  (0x3ull << KDY_KDYPF_DIST_SHIFT)
#define KDY_KDYPF_SIZE_SHIFT 3
#define KDY_KDYPF_SIZE_MASK  (0x3Full << KDY_KDYPF_SIZE_SHIFT)
#define KDY_KDYPF_BASE_SHIFT 12
#define KDY_KDYPF_BASE_MASK  (0xFFFFFFFull << KDY_KDYPF_BASE_SHIFT)
#define KDY_KDYPF_SIZE_MIN   12u
#define KDY_KDYPF_SIZE_MAX   40u

/* Build a kdypf value: distance 1 to 4, region of 2^log2_size bytes at base */
#define KDY_KDYPF(en, distance, log2_size, base)                                 \
  ((((unsigned long long)(en) & 1u) << KDY_KDYPF_EN_SHIFT) |                      \
   ((((unsigned long long)(distance) - 1u) & 3u) << KDY_KDYPF_DIST_SHIFT) |       \
   (((unsigned long long)(log2_size) & 0x3Fu) << KDY_KDYPF_SIZE_SHIFT) |          \
   ((unsigned long long)(base) & KDY_KDYPF_BASE_MASK))

/* Response kinds */
#define KDY_RSP_DONE   0u
#define KDY_RSP_SCALAR 1u
#define KDY_RSP_TRAP   2u

/* Trap causes */
#define KDY_CAUSE_ILLEGAL     2u
#define KDY_CAUSE_LD_MISALIGN 4u
#define KDY_CAUSE_LD_ACCESS   5u
#define KDY_CAUSE_ST_MISALIGN 6u
#define KDY_CAUSE_ST_ACCESS   7u
#define KDY_CAUSE_LD_PAGE     13u
#define KDY_CAUSE_ST_PAGE     15u

#endif /* KDY_VPU_CSR_H */
