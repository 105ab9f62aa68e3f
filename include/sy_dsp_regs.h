/* Stackyard-DSP register and memory map as seen by software */
#ifndef SY_DSP_REGS_H
#define SY_DSP_REGS_H

/* DMA slave address map */
#define SY_DMA_DTCM_BASE        0x00000000u
#define SY_DMA_ITCM_BASE        0x00100000u

/* Scalar address map: DTCM below DTCM_BYTES, AXI master above */
#define SY_DTCM_BASE            0x00000000u

/* Control register numbers for MVC */
#define SY_CR_CSR               0u
#define SY_CR_IER               1u
#define SY_CR_IFR               2u
#define SY_CR_ISTP              3u
#define SY_CR_IRP               4u
#define SY_CR_NRP               5u
#define SY_CR_EPC               6u
#define SY_CR_ECAUSE            7u
#define SY_CR_EADDR             8u
#define SY_CR_LC0               9u
#define SY_CR_LS0               10u
#define SY_CR_LE0               11u
#define SY_CR_LC1               12u
#define SY_CR_LS1               13u
#define SY_CR_LE1               14u
#define SY_CR_PRED              15u
#define SY_CR_CYCLO             16u
#define SY_CR_CYCHI             17u
#define SY_CR_EBT               18u
#define SY_CR_EBD               19u

/* CSR bits */
#define SY_CSR_GIE              (1u << 0)
#define SY_CSR_PGIE             (1u << 1)
#define SY_CSR_NPGIE            (1u << 2)
#define SY_CSR_EPGIE            (1u << 3)
#define SY_CSR_NMIACT           (1u << 4)
#define SY_CSR_EXCACT           (1u << 5)

/* Vector table entries, one fetch line each from ISTP */
#define SY_VEC_NMI              0u
#define SY_VEC_IRQ(n)           ((n) + 1u)
#define SY_VEC_EXC              17u
#define SY_ACK_ID_NMI           16u

/* Exception causes (ECAUSE, exc_cause_o) */
#define SY_EXC_ILLEGAL          1u
#define SY_EXC_COLLISION        2u
#define SY_EXC_MISALIGN         3u
#define SY_EXC_BUS              4u
#define SY_EXC_LOOP_OVF         5u
#define SY_EXC_DOUBLE           15u

#endif
