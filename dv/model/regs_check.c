#include "emb_regs.h"

/* SPOT VALUES */
EMB_STATIC_ASSERT(EMB_RING_REG(7, EMB_RING_STATUS) == 0x2ECu, "last ring register");
EMB_STATIC_ASSERT(EMB_REG_CLASS_MASK_ACTIVE(7) == 0x0BCu, "last class mask");
EMB_STATIC_ASSERT(EMB_REG_CACHE_BYPASS(EMB_MAX_PORTS - 1u) == 0x0FCu, "last cache counter");
EMB_STATIC_ASSERT(EMB_TABLE_ACTIVE(63) + EMB_TABLE_VERSION == 0x27F8u, "last table register");
EMB_STATIC_ASSERT(EMB_ROW_BYTES(EMB_FMT_INT4, EMB_SCALE_FP32, 5) == 11u, "INT4 row size");
EMB_STATIC_ASSERT(EMB_ROW_BYTES(EMB_FMT_BF16, EMB_SCALE_FP16, 128) == 256u, "BF16 row size");
EMB_STATIC_ASSERT(EMB_MODE(EMB_POOL_MEAN, EMB_OFMT_BF16, EMB_OPT_ADAGRAD) == 0x1Au, "mode byte");
EMB_STATIC_ASSERT(EMB_RING_CPL_OFFSET(0x1235u, 4) == 0xA0u, "completion slot");
EMB_STATIC_ASSERT(EMB_RING_USED(3u, 0xFFFEu) == 5u, "ring occupancy");
EMB_STATIC_ASSERT(EMB_REG_VERSION == 0x050u && EMB_VERSION_VALUE == 0x00000100u, "release 1.0");

uint32_t regs_check_config(uint32_t fmt, uint32_t cls)
{
  return EMB_SET(EMB_CONFIG_FORMAT, fmt) | EMB_SET(EMB_CONFIG_CLASS, cls) |
         EMB_SET(EMB_CONFIG_POLICY, EMB_POLICY_FAULT);
}

uint32_t regs_check_tag(const struct emb_cpl *record, uint32_t error_word)
{
  return record->tag + EMB_GET(error_word, EMB_ERR0_TAG);
}

void regs_check_command(struct emb_cmd *command)
{
  command->opcode = EMB_OP_FORWARD;
  command->flags = EMB_FLAG_WEIGHTS | EMB_FLAG_IRQ;
  command->mode = EMB_MODE(EMB_POOL_WSUM, EMB_OFMT_FP16, EMB_OPT_SGD);
  command->bags = 1;
  command->learning_rate = 0.5f;
}
