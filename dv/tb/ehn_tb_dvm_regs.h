// DVM register fields
#pragma once

#include "ehn_regs.h"

// Offsets and fields of the register description, for a header that does not carry them yet
#ifndef EHN_DVM_CTRL
#define EHN_DVM_CTRL 0x060u
#endif
#ifndef EHN_DVM_CTRL_EN
#define EHN_DVM_CTRL_EN (1u << 0)
#endif
#ifndef EHN_DVM_RNF_MASK
#define EHN_DVM_RNF_MASK 0x064u
#endif
#ifndef EHN_DVM_RND_MASK
#define EHN_DVM_RND_MASK 0x068u
#endif
#ifndef EHN_DVM_RND_MASK_MASK
#define EHN_DVM_RND_MASK_MASK 0xFFFFu
#endif
#ifndef EHN_ERR_SRC_DVM
#define EHN_ERR_SRC_DVM 11u
#endif
#ifndef EHN_IDLE_DVM
#define EHN_IDLE_DVM (1u << 8)
#endif
#ifndef EHN_DVM_INFO_CAUSE_SHIFT
#define EHN_DVM_INFO_CAUSE_SHIFT 28u
#define EHN_DVM_INFO_CAUSE_MASK 0xFu
#define EHN_DVM_INFO_OPCODE_SHIFT 24u
#define EHN_DVM_INFO_OPCODE_MASK 0xFu
#define EHN_DVM_INFO_NODE_SHIFT 16u
#define EHN_DVM_INFO_NODE_MASK 0x7Fu
#define EHN_DVM_INFO_TXN_SHIFT 8u
#define EHN_DVM_INFO_TXN_MASK 0xFFu
#define EHN_DVM_INFO_REQUESTER_SHIFT 0u
#define EHN_DVM_INFO_REQUESTER_MASK 0x7Fu
#define EHN_DVM_INFO_RESP_ERR_SHIFT 3u
#define EHN_DVM_INFO_RESP_ERR_MASK 0x3u
#define EHN_DVM_INFO_RESP_SHIFT 0u
#define EHN_DVM_INFO_RESP_MASK 0x7u
#endif
#ifndef EHN_DVM_CAUSE_EXPIRED
#define EHN_DVM_CAUSE_EXPIRED 1u
#define EHN_DVM_CAUSE_STRAY_ANSWER 2u
#define EHN_DVM_CAUSE_STRAY_DATA 3u
#define EHN_DVM_CAUSE_BAD_ANSWER 4u
#define EHN_DVM_CAUSE_POISON 5u
#define EHN_DVM_CAUSE_RESERVED_TYPE 6u
#endif
