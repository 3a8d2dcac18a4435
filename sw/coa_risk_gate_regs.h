/* Coari risk gate register map */

#ifndef COA_RISK_GATE_REGS_H
#define COA_RISK_GATE_REGS_H

/* Global registers */
#define COA_RISK_ID                     0x00000u
#define COA_RISK_BUILD                  0x00004u
#define COA_RISK_CONTROL                0x00010u
#define COA_RISK_STATUS                 0x00014u
#define COA_RISK_SETTLE_TIME            0x00018u
#define COA_RISK_TICK_INCREMENT         0x0001Cu
#define COA_RISK_TICK_MODULUS           0x00020u
#define COA_RISK_EVENTS                 0x00024u
#define COA_RISK_IRQ_ENABLE             0x00028u
#define COA_RISK_COUNTER_CLEAR          0x0002Cu
#define COA_RISK_SESSION_KILL_LO        0x00030u
#define COA_RISK_SESSION_KILL_HI        0x00034u

/* Exposure and used notional adjustment */
#define COA_RISK_ADJUST_TARGET          0x00040u
#define COA_RISK_ADJUST_DELTA_LO        0x00044u
#define COA_RISK_ADJUST_DELTA_HI        0x00048u
#define COA_RISK_ADJUST_COMMAND         0x0004Cu

/* Counters, cleared together by COUNTER_CLEAR */
#define COA_RISK_VERDICT_COUNT(k)       (0x00100u + 4u * (k))
#define COA_RISK_RESULT_COMMITTED       0x00140u
#define COA_RISK_RESULT_ABORTED         0x00144u
#define COA_RISK_RESULT_REFUSED         0x00148u
#define COA_RISK_RESULT_FORCED          0x0014Cu
#define COA_RISK_RESULT_OTHER           0x00150u
#define COA_RISK_DECISION_DROPS         0x00160u
#define COA_RISK_RESULT_DROPS           0x00164u
#define COA_RISK_UNDOS                  0x00168u
#define COA_RISK_TRIGGERS               0x0016Cu

/* Descriptors of session s, template t */
#define COA_RISK_DESC_BASE              0x10000u
#define COA_RISK_DESC(s, t)             (COA_RISK_DESC_BASE + 0x200u * (s) + 0x10u * (t))
#define COA_RISK_DESC_CONTROL(s, t)     (COA_RISK_DESC(s, t) + 0x0u)
#define COA_RISK_DESC_PRICE_WORD(s, t)  (COA_RISK_DESC(s, t) + 0x4u)
#define COA_RISK_DESC_QUANTITY_WORD(s, t) (COA_RISK_DESC(s, t) + 0x8u)

/* Instrument limits of instrument i */
#define COA_RISK_INSTR_BASE             0x20000u
#define COA_RISK_INSTR(i)               (COA_RISK_INSTR_BASE + 0x20u * (i))
#define COA_RISK_INSTR_ENABLE(i)        (COA_RISK_INSTR(i) + 0x00u)
#define COA_RISK_INSTR_MAX_QUANTITY(i)  (COA_RISK_INSTR(i) + 0x04u)
#define COA_RISK_INSTR_PRICE_LOW(i)     (COA_RISK_INSTR(i) + 0x08u)
#define COA_RISK_INSTR_PRICE_HIGH(i)    (COA_RISK_INSTR(i) + 0x0Cu)
#define COA_RISK_INSTR_MAX_NOTIONAL_LO(i) (COA_RISK_INSTR(i) + 0x10u)
#define COA_RISK_INSTR_MAX_NOTIONAL_HI(i) (COA_RISK_INSTR(i) + 0x14u)
#define COA_RISK_INSTR_BUY_LIMIT(i)     (COA_RISK_INSTR(i) + 0x18u)
#define COA_RISK_INSTR_SELL_LIMIT(i)    (COA_RISK_INSTR(i) + 0x1Cu)

/* Session limits, bucket and used notional of session s */
#define COA_RISK_SESSION_BASE           0x30000u
#define COA_RISK_SESSION(s)             (COA_RISK_SESSION_BASE + 0x20u * (s))
#define COA_RISK_SESSION_CREDIT_LO(s)   (COA_RISK_SESSION(s) + 0x00u)
#define COA_RISK_SESSION_CREDIT_HI(s)   (COA_RISK_SESSION(s) + 0x04u)
#define COA_RISK_SESSION_RATE(s)        (COA_RISK_SESSION(s) + 0x08u)
#define COA_RISK_SESSION_BURST(s)       (COA_RISK_SESSION(s) + 0x0Cu)
#define COA_RISK_SESSION_TOKENS(s)      (COA_RISK_SESSION(s) + 0x10u)
#define COA_RISK_SESSION_USED_LO(s)     (COA_RISK_SESSION(s) + 0x14u)
#define COA_RISK_SESSION_USED_HI(s)     (COA_RISK_SESSION(s) + 0x18u)

/* Open exposure of instrument i on one side */
#define COA_RISK_EXPOSURE_BASE          0x40000u
#define COA_RISK_EXPOSURE_LO(i, side)   (COA_RISK_EXPOSURE_BASE + 0x10u * (i) + 0x8u * (side))
#define COA_RISK_EXPOSURE_HI(i, side)   (COA_RISK_EXPOSURE_LO(i, side) + 0x4u)

/* ID value */
#define COA_RISK_ID_VALUE               0x434F5247u

/* BUILD fields */
#define COA_RISK_BUILD_SESSIONS_SHIFT   0
#define COA_RISK_BUILD_SESSIONS_MASK    0x000000FFu
#define COA_RISK_BUILD_TEMPLATES_SHIFT  8
#define COA_RISK_BUILD_TEMPLATES_MASK   0x0000FF00u
#define COA_RISK_BUILD_INSTRUMENTS_SHIFT 16
#define COA_RISK_BUILD_INSTRUMENTS_MASK 0xFFFF0000u

/* CONTROL bits */
#define COA_RISK_CONTROL_ENABLE         0x00000001u
#define COA_RISK_CONTROL_KILL           0x00000002u

/* STATUS bits */
#define COA_RISK_STATUS_DRAINING        0x00000001u
#define COA_RISK_STATUS_SETTLED         0x00000002u
#define COA_RISK_STATUS_ENABLED         0x00000004u
#define COA_RISK_STATUS_CLEARING        0x00000008u

/* Timing fields and reset values */
#define COA_RISK_SETTLE_TIME_MASK       0x00FFFFFFu
#define COA_RISK_SETTLE_TIME_RESET      1024u
#define COA_RISK_TICK_INCREMENT_MASK    0x0000FFFFu
#define COA_RISK_TICK_INCREMENT_RESET   64u
#define COA_RISK_TICK_MODULUS_MASK      0x0000FFFFu
#define COA_RISK_TICK_MODULUS_RESET     20625u

/* EVENTS and IRQ_ENABLE bits */
#define COA_RISK_EVENT_RESULT_DROP      0x00000001u
#define COA_RISK_EVENT_DECISION_DROP    0x00000002u
#define COA_RISK_EVENT_MISMATCH         0x00000004u
#define COA_RISK_EVENT_REJECT           0x00000008u
#define COA_RISK_EVENT_ENGINE_RESET     0x00000010u
#define COA_RISK_EVENT_MASK             0x0000001Fu

/* COUNTER_CLEAR */
#define COA_RISK_COUNTER_CLEAR_ALL      0x00000001u

/* ADJUST_TARGET fields */
#define COA_RISK_ADJUST_INDEX_SHIFT     0
#define COA_RISK_ADJUST_INDEX_MASK      0x000001FFu
#define COA_RISK_ADJUST_USED            0x80000000u
#define COA_RISK_ADJUST_EXPOSURE_TARGET(i, side) (2u * (i) + (side))
#define COA_RISK_ADJUST_USED_TARGET(s)  (COA_RISK_ADJUST_USED | (s))

/* DESC_CONTROL fields */
#define COA_RISK_DESC_PRICE_OFFSET_SHIFT    0
#define COA_RISK_DESC_PRICE_OFFSET_MASK     0x000001FFu
#define COA_RISK_DESC_QUANTITY_OFFSET_SHIFT 9
#define COA_RISK_DESC_QUANTITY_OFFSET_MASK  0x0003FE00u
#define COA_RISK_DESC_INSTRUMENT_SHIFT      18
#define COA_RISK_DESC_INSTRUMENT_MASK       0x03FC0000u
#define COA_RISK_DESC_SELL                  0x04000000u
#define COA_RISK_DESC_BIG_ENDIAN            0x08000000u
#define COA_RISK_DESC_PRICE_CONSTANT        0x10000000u
#define COA_RISK_DESC_QUANTITY_CONSTANT     0x20000000u
#define COA_RISK_DESC_VALID                 0x80000000u

/* Instrument and session fields */
#define COA_RISK_INSTR_ENABLED          0x00000001u
#define COA_RISK_SESSION_CREDIT_HI_MASK 0x7FFFFFFFu
#define COA_RISK_SESSION_RATE_MASK      0x0000FFFFu
#define COA_RISK_SESSION_BURST_MASK     0x0000FFFFu
#define COA_RISK_SESSION_TOKENS_MASK    0x00FFFFFFu
#define COA_RISK_TOKEN_ONE              256u

/* Sides */
#define COA_RISK_SIDE_BUY               0u
#define COA_RISK_SIDE_SELL              1u

/* Verdict codes, for VERDICT_COUNT and the verdict port */
#define COA_RISK_VERDICT_PASS           0u
#define COA_RISK_VERDICT_DISABLED       1u
#define COA_RISK_VERDICT_SESSION_KILLED 2u
#define COA_RISK_VERDICT_NO_DESCRIPTOR  3u
#define COA_RISK_VERDICT_INSTRUMENT_BLOCKED 4u
#define COA_RISK_VERDICT_RATE           5u
#define COA_RISK_VERDICT_FIELD          6u
#define COA_RISK_VERDICT_QUANTITY       7u
#define COA_RISK_VERDICT_PRICE          8u
#define COA_RISK_VERDICT_NOTIONAL       9u
#define COA_RISK_VERDICT_POSITION       10u
#define COA_RISK_VERDICT_CREDIT         11u
#define COA_RISK_VERDICT_STRATEGY_ABORT 12u
#define COA_RISK_VERDICT_CODES          13u

#endif /* COA_RISK_GATE_REGS_H */
