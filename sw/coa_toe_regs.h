/* Coari-TOE register map */

#ifndef COA_TOE_REGS_H
#define COA_TOE_REGS_H

/* Global registers */
#define COA_ID                      0x000000u
#define COA_BUILD                   0x000004u
#define COA_LOCAL_MAC_LO            0x000010u
#define COA_LOCAL_MAC_HI            0x000014u
#define COA_LOCAL_IP                0x000018u
#define COA_BG_CAP                  0x000020u

/* Timers */
#define COA_TICK_INCREMENT          0x000024u
#define COA_TICK_MODULUS            0x000028u
#define COA_RTO_MIN                 0x00002Cu
#define COA_RTO_MAX                 0x000030u
#define COA_RTO_INITIAL             0x000034u
#define COA_RETRY_LIMIT             0x000038u
#define COA_DELACK_TIME             0x00003Cu
#define COA_KEEPALIVE_IDLE          0x000040u
#define COA_KEEPALIVE_INTERVAL      0x000044u
#define COA_KEEPALIVE_COUNT         0x000048u
#define COA_TIME_WAIT_TIME          0x00004Cu
#define COA_TIME_NOW                0x000050u

/* Error status and interrupt */
#define COA_ERROR_STATUS            0x000080u
#define COA_ERROR_ENABLE            0x000084u
#define COA_EVENT_ENABLE            0x000088u
#define COA_IRQ_STATUS              0x00008Cu
#define COA_EVENT_SESSIONS_LO       0x000090u
#define COA_EVENT_SESSIONS_HI       0x000094u

/* Global counters, cleared by any write */
#define COA_FIELD_DROPS             0x0000C0u
#define COA_DECISION_DROPS          0x0000C4u
#define COA_DROP_COUNT(r)           (0x0000C8u + 4u * ((r) - 1u))

/* Open staging registers */
#define COA_OPEN_REMOTE_MAC_LO      0x000100u
#define COA_OPEN_REMOTE_MAC_HI      0x000104u
#define COA_OPEN_REMOTE_IP          0x000108u
#define COA_OPEN_PORTS              0x00010Cu
#define COA_OPEN_MSS                0x000110u
#define COA_OPEN_RCV_WINDOW         0x000114u
#define COA_OPEN_RCV_SCALE          0x000118u
#define COA_OPEN_ISN                0x00011Cu

/* Commands */
#define COA_COMMAND                 0x000140u
#define COA_COMMAND_STATUS          0x000144u

/* Per-session status */
#define COA_SESSION_BASE            0x010000u
#define COA_SESSION_STRIDE          64u
#define COA_SESSION(s)              (COA_SESSION_BASE + COA_SESSION_STRIDE * (s))
#define COA_SESSION_STATE(s)        (COA_SESSION(s) + 0x00u)
#define COA_SESSION_SND_UNA(s)      (COA_SESSION(s) + 0x04u)
#define COA_SESSION_SND_NXT(s)      (COA_SESSION(s) + 0x08u)
#define COA_SESSION_SND_WND(s)      (COA_SESSION(s) + 0x0Cu)
#define COA_SESSION_RCV_NXT(s)      (COA_SESSION(s) + 0x10u)
#define COA_SESSION_PEER(s)         (COA_SESSION(s) + 0x14u)
#define COA_SESSION_CREDIT(s)       (COA_SESSION(s) + 0x18u)
#define COA_SESSION_EVENTS(s)       (COA_SESSION(s) + 0x1Cu)
#define COA_SESSION_LAST_ERROR(s)   (COA_SESSION(s) + 0x20u)

/* Per-session counters, cleared by any write */
#define COA_COUNTER_BASE            0x020000u
#define COA_COUNTER(s, c)           (COA_COUNTER_BASE + 64u * (s) + 4u * (c))
#define COA_COUNT_ORDERS_LAUNCHED   0u
#define COA_COUNT_ORDERS_COMMITTED  1u
#define COA_COUNT_ORDERS_ABORTED    2u
#define COA_COUNT_ORDERS_FORCED     3u
#define COA_COUNT_ORDERS_REFUSED    4u
#define COA_COUNT_BYTES_COMMITTED   5u
#define COA_COUNT_SEGMENTS_RETRANSMITTED 6u
#define COA_COUNT_RTO_TIMEOUTS      7u
#define COA_COUNT_FAST_RETRANSMITS  8u
#define COA_COUNT_DUP_ACKS          9u
#define COA_COUNT_SEGMENTS_RECEIVED 10u
#define COA_COUNT_BYTES_DELIVERED   11u
#define COA_COUNT_SEGMENTS_DROPPED  12u

/* Descriptors, templates and rings */
#define COA_DESC_BASE               0x040000u
#define COA_DESC(s, t)              (COA_DESC_BASE + 256u * (s) + 8u * (t))
#define COA_DESC_STATUS(s, t)       (COA_DESC(s, t) + 0x04u)
#define COA_TEMPLATE_BASE           0x100000u
#define COA_TEMPLATE(s, t, j)       (COA_TEMPLATE_BASE + 8192u * (s) + 256u * (t) + 4u * (j))
#define COA_RING_BASE               0x180000u
#define COA_RING(s, j)              (COA_RING_BASE + 8192u * (s) + 4u * (j))

/* ID value */
#define COA_ID_VALUE                0x434F4131u

/* BUILD fields */
#define COA_BUILD_SESSIONS_SHIFT    0
#define COA_BUILD_SESSIONS_MASK     0x000000FFu
#define COA_BUILD_TEMPLATES_SHIFT   8
#define COA_BUILD_TEMPLATES_MASK    0x0000FF00u
#define COA_BUILD_RING_LOG2_SHIFT   16
#define COA_BUILD_RING_LOG2_MASK    0x00FF0000u

/* LOCAL_MAC_HI and OPEN_REMOTE_MAC_HI */
#define COA_MAC_HI_MASK             0x0000FFFFu

/* BG_CAP */
#define COA_BG_CAP_MASK             0x000007FFu
#define COA_BG_CAP_MIN              64u
#define COA_BG_CAP_MAX              1518u
#define COA_BG_CAP_RESET            1518u

/* Timer fields and reset values */
#define COA_TICK_INCREMENT_MASK     0x0000FFFFu
#define COA_TICK_INCREMENT_RESET    64u
#define COA_TICK_MODULUS_MASK       0x0000FFFFu
#define COA_TICK_MODULUS_RESET      20625u
#define COA_RTO_MASK                0x000FFFFFu
#define COA_RTO_LIMIT_MIN           50u
#define COA_RTO_LIMIT_MAX           1000000u
#define COA_RTO_MIN_RESET           1000u
#define COA_RTO_MAX_RESET           1000000u
#define COA_RTO_INITIAL_RESET       1000000u
#define COA_RETRY_LIMIT_MASK        0x000000FFu
#define COA_RETRY_LIMIT_RESET       8u
#define COA_DELACK_TIME_MASK        0x0000FFFFu
#define COA_DELACK_TIME_RESET       200u
#define COA_KEEPALIVE_IDLE_MASK     0x7FFFFFFFu
#define COA_KEEPALIVE_IDLE_RESET    0u
#define COA_KEEPALIVE_INTERVAL_MASK 0x7FFFFFFFu
#define COA_KEEPALIVE_INTERVAL_RESET 1000000u
#define COA_KEEPALIVE_COUNT_MASK    0x000000FFu
#define COA_KEEPALIVE_COUNT_RESET   5u
#define COA_TIME_WAIT_TIME_MASK     0x7FFFFFFFu
#define COA_TIME_WAIT_TIME_RESET    1000000u

/* ERROR_STATUS and ERROR_ENABLE bits */
#define COA_ERROR_RTX_GIVE_UP       0x00000001u
#define COA_ERROR_KEEPALIVE_GIVE_UP 0x00000002u
#define COA_ERROR_RST_RECEIVED      0x00000004u
#define COA_ERROR_FIFO_DROP         0x00000008u
#define COA_ERROR_FORCED_ABORT      0x00000010u
#define COA_ERROR_STRATEGY_DROP     0x00000020u
#define COA_ERROR_MASK              0x0000003Fu
#define COA_ERROR_ENABLE_RESET      0u

/* SESSION_EVENTS and EVENT_ENABLE bits */
#define COA_EVENT_ESTABLISHED       0x00000001u
#define COA_EVENT_PEER_FIN          0x00000002u
#define COA_EVENT_RST               0x00000004u
#define COA_EVENT_CLOSED            0x00000008u
#define COA_EVENT_GIVE_UP           0x00000010u
#define COA_EVENT_MASK              0x0000001Fu
#define COA_EVENT_ENABLE_RESET      0u

/* IRQ_STATUS bits */
#define COA_IRQ_STATUS_ERROR        0x00000001u
#define COA_IRQ_STATUS_EVENT        0x00000002u

/* SESSION_LAST_ERROR codes */
#define COA_LAST_ERROR_MASK         0x0000000Fu
#define COA_LAST_ERROR_NONE         0u
#define COA_LAST_ERROR_RST          1u
#define COA_LAST_ERROR_RTX_GIVE_UP  2u
#define COA_LAST_ERROR_KEEPALIVE    3u
#define COA_LAST_ERROR_HOST_ABORT   4u

/* Receive drop reasons, for COA_DROP_COUNT */
#define COA_DROP_MAC_ERROR          1u
#define COA_DROP_DEST_MAC           2u
#define COA_DROP_ETHERTYPE          3u
#define COA_DROP_IP_HEADER          4u
#define COA_DROP_DEST_IP            5u
#define COA_DROP_IP_CHECKSUM        6u
#define COA_DROP_LENGTH             7u
#define COA_DROP_TCP_CHECKSUM       8u
#define COA_DROP_NO_SESSION         9u
#define COA_DROP_SEQUENCE           10u
#define COA_DROP_FIFO_FULL          11u
#define COA_DROP_STATE              12u

/* OPEN_PORTS */
#define COA_OPEN_PORTS_LOCAL_SHIFT  0
#define COA_OPEN_PORTS_LOCAL_MASK   0x0000FFFFu
#define COA_OPEN_PORTS_REMOTE_SHIFT 16
#define COA_OPEN_PORTS_REMOTE_MASK  0xFFFF0000u

/* OPEN_MSS, OPEN_RCV_WINDOW and OPEN_RCV_SCALE */
#define COA_OPEN_MSS_MASK           0x000007FFu
#define COA_OPEN_MSS_MIN            64u
#define COA_OPEN_MSS_MAX            1460u
#define COA_OPEN_RCV_WINDOW_MASK    0x3FFFFFFFu
#define COA_OPEN_RCV_SCALE_MASK     0x0000000Fu
#define COA_OPEN_RCV_SCALE_MAX      14u

/* COMMAND fields and codes */
#define COA_COMMAND_SESSION_SHIFT   0
#define COA_COMMAND_SESSION_MASK    0x0000003Fu
#define COA_COMMAND_CODE_SHIFT      28
#define COA_COMMAND_CODE_MASK       0xF0000000u
#define COA_CMD_OPEN                1u
#define COA_CMD_CLOSE               2u
#define COA_CMD_ABORT               3u
#define COA_COMMAND_WORD(code, s) \
    ((((code) << COA_COMMAND_CODE_SHIFT) & COA_COMMAND_CODE_MASK) | \
     ((s) & COA_COMMAND_SESSION_MASK))

/* COMMAND_STATUS fields and results */
#define COA_COMMAND_STATUS_BUSY     0x00000001u
#define COA_COMMAND_STATUS_RESULT_SHIFT 8
#define COA_COMMAND_STATUS_RESULT_MASK  0x00000F00u
#define COA_RESULT_DONE             0u
#define COA_RESULT_NOT_CLOSED       1u
#define COA_RESULT_NOT_OPEN         2u
#define COA_RESULT_BAD_PARAMETER    3u
#define COA_RESULT_NOT_SUPPORTED    4u
#define COA_RESULT_WRONG_STATE      5u

/* SESSION_STATE fields and states */
#define COA_SESSION_STATE_SHIFT     0
#define COA_SESSION_STATE_MASK      0x0000000Fu
#define COA_SESSION_STATE_CLOSING   0x00000010u
#define COA_STATE_CLOSED            0u
#define COA_STATE_SYN_SENT          1u
#define COA_STATE_ESTABLISHED       2u
#define COA_STATE_FIN_WAIT_1        3u
#define COA_STATE_FIN_WAIT_2        4u
#define COA_STATE_CLOSING           5u
#define COA_STATE_TIME_WAIT         6u
#define COA_STATE_CLOSE_WAIT        7u
#define COA_STATE_LAST_ACK          8u

/* SESSION_PEER and SESSION_CREDIT fields */
#define COA_SESSION_PEER_MSS_SHIFT  0
#define COA_SESSION_PEER_MSS_MASK   0x000007FFu
#define COA_SESSION_PEER_SCALE_SHIFT 16
#define COA_SESSION_PEER_SCALE_MASK 0x000F0000u
#define COA_SESSION_PEER_SCALING    0x00100000u
#define COA_SESSION_CREDIT_MASK     0x00003FFFu

/* DESC fields */
#define COA_DESC_LENGTH_SHIFT       0
#define COA_DESC_LENGTH_MASK        0x000001FFu
#define COA_DESC_PAD_MODE           0x00000200u
#define COA_DESC_PAD_OFFSET_SHIFT   16
#define COA_DESC_PAD_OFFSET_MASK    0x01FF0000u

/* DESC_STATUS fields */
#define COA_DESC_STATUS_SUM_MASK    0x0000FFFFu
#define COA_DESC_STATUS_VALID       0x80000000u

#endif /* COA_TOE_REGS_H */
