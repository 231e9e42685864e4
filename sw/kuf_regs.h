/* Keelung-UF register map for software */
#ifndef KUF_REGS_H
#define KUF_REGS_H

/* Register offsets */
#define KUF_REG_ID              0x000u
#define KUF_REG_VERSION         0x004u
#define KUF_REG_CTRL            0x008u
#define KUF_REG_STATUS          0x00cu
#define KUF_REG_IRQ_MASK        0x010u
#define KUF_REG_CONFIG          0x014u
#define KUF_REG_ACTIVE          0x018u
#define KUF_REG_ROUND_PERIOD    0x01cu
#define KUF_REG_WINDOWS         0x020u
#define KUF_REG_CLUSTERS        0x024u
#define KUF_REG_GROW_STEPS      0x028u
#define KUF_REG_DROP_OVF        0x02cu
#define KUF_REG_DROP_FRAME      0x030u
#define KUF_REG_WORST_CYC       0x034u
#define KUF_REG_WORST_WIN       0x038u
#define KUF_REG_OBSERVABLES     0x03cu
#define KUF_REG_STAGGER         0x040u
#define KUF_REG_FRAME_SEL       0x044u
#define KUF_REG_FRAME_DATA      0x048u
#define KUF_REG_WEIGHTS         0x04cu
#define KUF_REG_LEAK_ROUNDS     0x050u

#define KUF_ID_VALUE            0x4b554631u
#define KUF_VERSION_VALUE       0x00010003u

/* CTRL */
#define KUF_CTRL_CLR_COUNTERS   (1u << 0)

/* STATUS: sticky bits are write-one-to-clear */
#define KUF_ST_OVERFLOW         (1u << 0)
#define KUF_ST_FRAMING          (1u << 1)
#define KUF_ST_BAD_CONFIG       (1u << 2)
#define KUF_ST_EPOCH_FULL       (1u << 3)
#define KUF_ST_STICKY_MASK      0xfu
#define KUF_ST_PENDING          (1u << 8)
#define KUF_ST_BUSY             (1u << 9)

/* CONFIG and ACTIVE */
#define KUF_CFG_DIST_SHIFT      0
#define KUF_CFG_DIST_MASK       (0x1fu << KUF_CFG_DIST_SHIFT)
#define KUF_CFG_WIN_SHIFT       8
#define KUF_CFG_WIN_MASK        (0x3fu << KUF_CFG_WIN_SHIFT)
#define KUF_CFG_BASIS_SHIFT     16
#define KUF_CFG_BASIS_MASK      (0x3u << KUF_CFG_BASIS_SHIFT)
#define KUF_CFG_CODECAP         (1u << 20)
#define KUF_CFG_ERASURE         (1u << 21)
#define KUF_CFG_CORR            (1u << 22)
#define KUF_CFG_LEAK            (1u << 23)
#define KUF_CFG_STREAMS_SHIFT   24
#define KUF_CFG_STREAMS_MASK    (0x3u << KUF_CFG_STREAMS_SHIFT)
#define KUF_CFG_LOGICAL         (1u << 28)

#define KUF_BASIS_X             0u
#define KUF_BASIS_Z             1u
#define KUF_BASIS_BOTH          2u

/* streams is the stream count, 1 to 4 */
#define KUF_CFG_VALUE(dist, win, basis, codecap, erasure, streams, logical) \
    ((((unsigned)(dist) << KUF_CFG_DIST_SHIFT) & KUF_CFG_DIST_MASK) |       \
     (((unsigned)(win) << KUF_CFG_WIN_SHIFT) & KUF_CFG_WIN_MASK) |          \
     (((unsigned)(basis) << KUF_CFG_BASIS_SHIFT) & KUF_CFG_BASIS_MASK) |    \
     ((codecap) ? KUF_CFG_CODECAP : 0u) |                                   \
     ((erasure) ? KUF_CFG_ERASURE : 0u) |                                   \
     ((((unsigned)(streams) - 1u) << KUF_CFG_STREAMS_SHIFT) &               \
      KUF_CFG_STREAMS_MASK) |                                               \
     ((logical) ? KUF_CFG_LOGICAL : 0u))

#define KUF_CONFIG_RESET        0x00022211u
#define KUF_ROUND_PERIOD_RESET  575u
#define KUF_ROUND_PERIOD_MASK   0xffffu

/* OBSERVABLES: two bits per stream */
#define KUF_OBS_X(stream)       (1u << (2u * (stream)))
#define KUF_OBS_Z(stream)       (1u << (2u * (stream) + 1u))

/* STAGGER: six bits per stream */
#define KUF_STAGGER_W           6
#define KUF_STAGGER_K(value, stream) \
    (((value) >> (KUF_STAGGER_W * (stream))) & 0x3fu)

/* WEIGHTS: a 4-bit field per basis and edge class, weights 1 to 7 */
#define KUF_CLASS_NWSE          0u
#define KUF_CLASS_NESW          1u
#define KUF_CLASS_TIME          2u
#define KUF_CLASS_BOUNDARY      3u
#define KUF_WEIGHTS_RESET       0x22222222u
#define KUF_WEIGHTS_SHIFT(basis, edge_class) (4u * (4u * (basis) + (edge_class)))
#define KUF_WEIGHTS_FIELD(value, basis, edge_class) \
    (((value) >> KUF_WEIGHTS_SHIFT(basis, edge_class)) & 0xfu)
#define KUF_WEIGHTS_SET(weight, basis, edge_class) \
    (((unsigned)(weight) & 0xfu) << KUF_WEIGHTS_SHIFT(basis, edge_class))

/* FRAME_SEL */
#define KUF_FSEL_WORD_SHIFT     0
#define KUF_FSEL_WORD_MASK      (0xfu << KUF_FSEL_WORD_SHIFT)
#define KUF_FSEL_PAULI_Z        (1u << 8)
#define KUF_FSEL_STREAM_SHIFT   12
#define KUF_FSEL_STREAM_MASK    (0x3u << KUF_FSEL_STREAM_SHIFT)
#define KUF_FRAME_WORDS         10u

/* Output record TUSER */
#define KUF_OUT_U_BASIS         (1u << 0)
#define KUF_OUT_U_LOGICAL       (1u << 1)

#endif
