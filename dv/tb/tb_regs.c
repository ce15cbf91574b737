/* Register header values for the testbench, looked up by macro name */

#include <stdlib.h>
#include <string.h>
#include "../../sw/cd_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ENTRY(name) {#name, (unsigned)(name)}

static const struct {
  const char *name;
  unsigned value;
} header_values[] = {
    ENTRY(CD_ID), ENTRY(CD_LINK_CFG), ENTRY(CD_LINK_CTRL), ENTRY(CD_LINK_STS), ENTRY(CD_LANE_STS),
    ENTRY(CD_RX_MAP0), ENTRY(CD_RX_MAP1), ENTRY(CD_RX_MAP2), ENTRY(CD_PWR_CFG), ENTRY(CD_PWR_TMR),
    ENTRY(CD_WPOL_CFG), ENTRY(CD_CRD_ALLOC0), ENTRY(CD_CRD_ALLOC1), ENTRY(CD_WRR), ENTRY(CD_RTX_CFG),
    ENTRY(CD_CRD_CFG), ENTRY(CD_ERR_STS), ENTRY(CD_IRQ_EN), ENTRY(CD_ERR_LOG), ENTRY(CD_RMT_CTRL),
    ENTRY(CD_RMT_WDATA), ENTRY(CD_RMT_RDATA), ENTRY(CD_WPOL_THR), ENTRY(CD_TX_MSG0),
    ENTRY(CD_RX_MSG0), ENTRY(CD_TX_FLITS), ENTRY(CD_RX_FLITS), ENTRY(CD_CRC_ERRS),
    ENTRY(CD_NAKS_TX), ENTRY(CD_NAKS_RX), ENTRY(CD_REPLAYS), ENTRY(CD_RETRAINS),
    ENTRY(CD_TIMEOUTS), ENTRY(CD_RES0), ENTRY(CD_LANE_ERR0), ENTRY(CD_WAKE_LAST),
    ENTRY(CD_WAKE_MAX), ENTRY(CD_WAKES), ENTRY(CD_FEC_CORR), ENTRY(CD_FEC_UNCORR),
    ENTRY(CD_ID_VALUE),

    /* Reset values */
    ENTRY(CD_LINK_CFG_RST), ENTRY(CD_PWR_CFG_RST), ENTRY(CD_PWR_TMR_RST), ENTRY(CD_WPOL_CFG_RST),
    ENTRY(CD_CRD_ALLOC0_RST), ENTRY(CD_CRD_ALLOC1_RST), ENTRY(CD_WRR_RST), ENTRY(CD_RTX_CFG_RST),
    ENTRY(CD_CRD_CFG_RST), ENTRY(CD_WPOL_THR_RST),

    /* Fields */
    ENTRY(CD_LINK_CFG_WIDTH_MASK), ENTRY(CD_LINK_CFG_SPARE_EN), ENTRY(CD_LINK_CFG_WPOL_EN),
    ENTRY(CD_LINK_CFG_XMON_EN), ENTRY(CD_LINK_CFG_AUTO_TRAIN), ENTRY(CD_LINK_CTRL_TRAIN),
    ENTRY(CD_LINK_CTRL_RETRAIN), ENTRY(CD_LINK_CTRL_DISABLE), ENTRY(CD_LINK_STS_ACTIVE),
    ENTRY(CD_LINK_STS_LSTATE_MASK), ENTRY(CD_LINK_STS_TX_WIDTH_MASK),
    ENTRY(CD_LINK_STS_RX_WIDTH_MASK), ENTRY(CD_LINK_STS_PSTATE_MASK), ENTRY(CD_LINK_STS_REVERSED),
    ENTRY(CD_LINK_STS_SB_UP), ENTRY(CD_LANE_STS_GOOD_MASK), ENTRY(CD_PWR_CFG_QSTATE_MASK),
    ENTRY(CD_PWR_CFG_QSTATE_SLEEP), ENTRY(CD_PWR_CFG_QSTATE_OFF), ENTRY(CD_PWR_CFG_STANDBY_EN),
    ENTRY(CD_PWR_CFG_IDLE_MASK), ENTRY(CD_PWR_TMR_QACCEPT_MASK), ENTRY(CD_PWR_TMR_QACTIVE_IDLE_MASK),
    ENTRY(CD_WPOL_CFG_WINDOW_MASK), ENTRY(CD_CRD_ALLOC1_RAW_MASK), ENTRY(CD_CRD_ALLOC1_POOL_CAP_MASK),
    ENTRY(CD_RTX_CFG_TIMEOUT_MASK), ENTRY(CD_RTX_CFG_COALESCE_MASK), ENTRY(CD_RTX_CFG_RETRAIN_MASK),
    ENTRY(CD_CRD_CFG_POLL_MASK), ENTRY(CD_CRD_CFG_ST_FLUSH_MASK), ENTRY(CD_ERR_CRC),
    ENTRY(CD_ERR_RETRAIN), ENTRY(CD_ERR_LINK_DOWN), ENTRY(CD_ERR_PROTO), ENTRY(CD_ERR_SB),
    ENTRY(CD_ERR_CUT_PKT), ENTRY(CD_ERR_SLVERR), ENTRY(CD_ERR_LANE), ENTRY(CD_RMT_CTRL_ADDR_MASK),
    ENTRY(CD_RMT_CTRL_WRITE), ENTRY(CD_RMT_CTRL_ERR), ENTRY(CD_RMT_CTRL_GO),
    ENTRY(CD_WPOL_THR_X8_MASK), ENTRY(CD_WPOL_THR_X4_MASK), ENTRY(CD_WPOL_THR_BACKLOG_MASK),
    ENTRY(CD_LINK_CFG_FEC_EN), ENTRY(CD_LINK_CFG_LT_THRESH_MASK), ENTRY(CD_LINK_CFG_LT_THRESH_SHIFT),
    ENTRY(CD_LINK_STS_FEC), ENTRY(CD_PST_ACTIVE), ENTRY(CD_PST_STANDBY), ENTRY(CD_PST_SLEEP), ENTRY(CD_PST_OFF),
    ENTRY(CD_LST_DOWN), ENTRY(CD_LST_ACTIVE), ENTRY(CD_LST_SLEEP),
};

/* Returns 1 and the value when the header defines the name */
int tb_reg_header(const char *name, unsigned *value) {
  for (size_t i = 0; i < sizeof header_values / sizeof header_values[0]; i++) {
    if (strcmp(header_values[i].name, name) == 0) {
      *value = header_values[i].value;
      return 1;
    }
  }
  return 0;
}

/* Indexed registers through the header's macros: "CD_LANE_ERR7" gives CD_LANE_ERR(7) */
unsigned tb_reg_indexed(const char *name) {
  static const struct {
    const char *base;
    int which;
  } bases[] = {{"CD_TX_MSG", 0}, {"CD_RX_MSG", 1}, {"CD_RES", 2}, {"CD_LANE_ERR", 3}};
  for (size_t i = 0; i < sizeof bases / sizeof bases[0]; i++) {
    size_t length = strlen(bases[i].base);
    if (strncmp(name, bases[i].base, length) != 0) continue;
    unsigned n = (unsigned)atoi(name + length);
    switch (bases[i].which) {
      case 0: return CD_TX_MSG(n);
      case 1: return CD_RX_MSG(n);
      case 2: return CD_RES(n);
      default: return CD_LANE_ERR(n);
    }
  }
  return 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
