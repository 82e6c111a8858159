#ifndef BFA_REGS_H
#define BFA_REGS_H

#include <stdint.h>

/* ADDRESS MAP (default configuration) */
#define BFA_ATOMIC_BASE        0x40000000u
#define BFA_ATOMIC_SIZE        0x00100000u
#define BFA_SYNC_BASE          0x40100000u
#define BFA_SYNC_SIZE          0x00010000u
#define BFA_PAGE_BYTES         4096u
#define BFA_LINE_BYTES         64u
#define BFA_NUM_PAGES          256u
#define BFA_NUM_LOCKS          256u
#define BFA_NUM_THREADS        128u
#define BFA_NUM_BARRIERS       64u

/* DUAL-DIE CONFIGURATION */
/* The peer instance has as many threads as this one. A single die has no peer threads. */
#define BFA_DUAL_DIE_PEER_THREADS  128u
#define BFA_DUAL_DIE_FWD_DEPTH     8u

/* SYNC COMMAND OFFSET */
/* The kind is the area (bit 14) and the command (bits 13:12) together, and kind 7 is refused.
   Offset bit 15 sends a command or status read to the peer die. A command with bit 15 is
   refused on a single die, and so is ARRIVE with bit 15 on every die. */
#define BFA_SYNC_AREA_SHIFT    14u
#define BFA_SYNC_AREA_MASK     0x1u
#define BFA_SYNC_COMMAND_SHIFT 12u
#define BFA_SYNC_COMMAND_MASK  0x3u
#define BFA_SYNC_KIND_SHIFT    12u
#define BFA_SYNC_KIND_MASK     0x7u
#define BFA_SYNC_INDEX_SHIFT   4u
#define BFA_SYNC_INDEX_MASK    0xFFu
#define BFA_SYNC_PEER_BIT      15u

/* Area 0 */
#define BFA_SYNC_ACQUIRE        0u
#define BFA_SYNC_ACQUIRE_SHARED 1u
#define BFA_SYNC_RELEASE        2u
#define BFA_SYNC_ARRIVE         3u

/* Area 1, for condition variables */
#define BFA_SYNC_WAIT           4u
#define BFA_SYNC_SIGNAL         5u
#define BFA_SYNC_BROADCAST      6u

#define BFA_SYNC_KIND(area, command) \
  ((((uint32_t)(area) & BFA_SYNC_AREA_MASK) << 2) | ((uint32_t)(command) & BFA_SYNC_COMMAND_MASK))

#define BFA_SYNC_OFFSET(kind, index) \
  ((((uint32_t)(kind) & BFA_SYNC_KIND_MASK) << BFA_SYNC_KIND_SHIFT) | \
   (((uint32_t)(index) & BFA_SYNC_INDEX_MASK) << BFA_SYNC_INDEX_SHIFT))

#define BFA_SYNC_PEER_OFFSET(kind, index) \
  (BFA_SYNC_OFFSET(kind, index) | (1u << BFA_SYNC_PEER_BIT))

/* SYNC COMMAND DATA */
/* The 16-byte command is two little-endian 64-bit words: word 0 holds the deadline and
   word 1 holds data bits [127:64]. */
#define BFA_SYNC_PRIORITY_LSB  64u
#define BFA_SYNC_SENSE_BIT     66u
#define BFA_NO_DEADLINE        UINT64_MAX

#define BFA_SYNC_WORD1_PRIORITY_SHIFT 0u
#define BFA_SYNC_WORD1_PRIORITY_MASK  0x3ull
#define BFA_SYNC_WORD1_SENSE_SHIFT    2u

#define BFA_SYNC_WORD1(priority, sense) \
  ((((uint64_t)(priority) & BFA_SYNC_WORD1_PRIORITY_MASK) << BFA_SYNC_WORD1_PRIORITY_SHIFT) | \
   (((uint64_t)(sense) & 1u) << BFA_SYNC_WORD1_SENSE_SHIFT))

/* STATUS WORD */
#define BFA_STATUS_STATE_SHIFT   0u
#define BFA_STATUS_STATE_MASK    0x7u
#define BFA_STATUS_BARRIER_BIT   3u
#define BFA_STATUS_SHARED_BIT    4u
#define BFA_STATUS_INDEX_SHIFT   8u
#define BFA_STATUS_INDEX_MASK    0xFFu
#define BFA_STATUS_ERROR_SHIFT   16u
#define BFA_STATUS_ERROR_MASK    0xFu

#define BFA_STATUS_STATE(word)  (((word) >> BFA_STATUS_STATE_SHIFT) & BFA_STATUS_STATE_MASK)
#define BFA_STATUS_INDEX(word)  (((word) >> BFA_STATUS_INDEX_SHIFT) & BFA_STATUS_INDEX_MASK)
#define BFA_STATUS_ERROR(word)  (((word) >> BFA_STATUS_ERROR_SHIFT) & BFA_STATUS_ERROR_MASK)

#define BFA_STATE_RESET     0u
#define BFA_STATE_IDLE      1u
#define BFA_STATE_GRANTED   2u
#define BFA_STATE_WAITING   3u
#define BFA_STATE_TIMEOUT   4u
#define BFA_STATE_RELEASED  5u
#define BFA_STATE_ERROR     6u

/* SYNC ERROR CODES */
#define BFA_SYNC_ERR_NONE              0u
#define BFA_SYNC_ERR_NOT_HOLDER        1u
#define BFA_SYNC_ERR_ALREADY_HELD      2u
#define BFA_SYNC_ERR_THREAD_WAITING    3u
#define BFA_SYNC_ERR_SHARED_EXCLUSIVE  4u
#define BFA_SYNC_ERR_BARRIER_SENSE     5u
#define BFA_SYNC_ERR_BARRIER_DISABLED  6u
#define BFA_SYNC_ERR_BAD_INDEX         7u
#define BFA_SYNC_ERR_BAD_THREAD        8u
#define BFA_SYNC_ERR_WRONG_MODE        9u
#define BFA_SYNC_ERR_COUNT_OVERFLOW    10u
#define BFA_SYNC_ERR_PEER_DOWN         11u
#define BFA_SYNC_ERR_PEER_RESET        12u

/* REGISTER OFFSETS */
#define BFA_REG_ID               0x0000u
#define BFA_REG_ERR_STATUS       0x0010u
#define BFA_REG_ERR_ENABLE       0x0014u
#define BFA_REG_ERR_COUNT        0x0018u
#define BFA_REG_ERR_INFO         0x0020u
#define BFA_REG_ERR_ADDR_LOW     0x0024u
#define BFA_REG_ERR_ADDR_HIGH    0x0028u
#define BFA_REG_LINK_STATUS      0x0030u
#define BFA_REG_PAGE_BASE        0x0100u
#define BFA_REG_LOCK_MODE_BASE   0x0400u
#define BFA_REG_STATUS_BASE      0x0800u
#define BFA_REG_PEER_STATUS_BASE 0x0A00u
#define BFA_REG_LOCK_COUNT_BASE  0x0C00u
#define BFA_REG_BARRIER_BASE     0x1000u
#define BFA_REG_BARRIER_STRIDE   32u

#define BFA_REG_BARRIER_CONFIG        0x00u
#define BFA_REG_BARRIER_STATE         0x04u
#define BFA_REG_BARRIER_RELEASE_LOW   0x08u
#define BFA_REG_BARRIER_RELEASE_HIGH  0x0Cu
#define BFA_REG_BARRIER_PERIOD_LOW    0x10u
#define BFA_REG_BARRIER_PERIOD_HIGH   0x14u

#define BFA_REG_PAGE(word)        (BFA_REG_PAGE_BASE + 4u * (uint32_t)(word))
#define BFA_REG_LOCK_MODE(lock)   (BFA_REG_LOCK_MODE_BASE + 4u * (uint32_t)(lock))
#define BFA_REG_STATUS(thread)    (BFA_REG_STATUS_BASE + 4u * (uint32_t)(thread))
#define BFA_REG_PEER_STATUS(thread) \
  (BFA_REG_PEER_STATUS_BASE + 4u * (uint32_t)(thread))
#define BFA_REG_LOCK_COUNT(lock)  (BFA_REG_LOCK_COUNT_BASE + 4u * (uint32_t)(lock))
#define BFA_REG_BARRIER(barrier, reg) \
  (BFA_REG_BARRIER_BASE + BFA_REG_BARRIER_STRIDE * (uint32_t)(barrier) + (uint32_t)(reg))

#define BFA_ID_VALUE             0xBFA00100u

/* PAGE ATTRIBUTES */
#define BFA_PAGE_BIT(page)       (1u << ((page) % 32u))
#define BFA_PAGE_WORD(page)      ((page) / 32u)

/* LOCK MODES */
/* LockMode keeps the mutex and the initial count as written in every mode. A semaphore uses
   the initial count and a condition variable the mutex. */
#define BFA_LOCK_MODE_SHIFT          0u
#define BFA_LOCK_MODE_MASK           0x7u
#define BFA_LOCK_MODE_FIFO           0u
#define BFA_LOCK_MODE_PRIORITY       1u
#define BFA_LOCK_MODE_READER_WRITER  2u
#define BFA_LOCK_MODE_SEMAPHORE      3u
#define BFA_LOCK_MODE_CONDITION      4u
#define BFA_LOCK_MUTEX_SHIFT         8u
#define BFA_LOCK_MUTEX_MASK          0xFFu
#define BFA_LOCK_INITIAL_SHIFT       16u
#define BFA_LOCK_INITIAL_MASK        0xFFFFu

#define BFA_LOCK_CONFIG(mode, mutex, initial) \
  ((((uint32_t)(mode) & BFA_LOCK_MODE_MASK) << BFA_LOCK_MODE_SHIFT) | \
   (((uint32_t)(mutex) & BFA_LOCK_MUTEX_MASK) << BFA_LOCK_MUTEX_SHIFT) | \
   (((uint32_t)(initial) & BFA_LOCK_INITIAL_MASK) << BFA_LOCK_INITIAL_SHIFT))

#define BFA_LOCK_MODE(word)     (((word) >> BFA_LOCK_MODE_SHIFT) & BFA_LOCK_MODE_MASK)
#define BFA_LOCK_MUTEX(word)    (((word) >> BFA_LOCK_MUTEX_SHIFT) & BFA_LOCK_MUTEX_MASK)
#define BFA_LOCK_INITIAL(word)  (((word) >> BFA_LOCK_INITIAL_SHIFT) & BFA_LOCK_INITIAL_MASK)

/* LockCount reads the count in semaphore mode and zero otherwise */
#define BFA_LOCK_COUNT_MASK          0xFFFFu
#define BFA_SEM_COUNT_MAX            65535u

/* BARRIER CONFIG AND STATE */
#define BFA_BARRIER_ENABLE_BIT       31u
#define BFA_BARRIER_TIMED_BIT        30u
#define BFA_BARRIER_COUNT_SHIFT      0u
#define BFA_BARRIER_COUNT_MASK       0xFFu

#define BFA_BARRIER_SENSE_BIT        0u
#define BFA_BARRIER_PENDING_BIT      1u
#define BFA_BARRIER_ARRIVED_SHIFT    8u
#define BFA_BARRIER_ARRIVED_MASK     0xFFu

/* LINK STATUS */
/* Mapped only with a peer die, and read-only */
#define BFA_LINK_PEER_ALIVE_BIT      0u
#define BFA_LINK_PEER_READY_BIT      1u
#define BFA_LINK_READY_BIT           2u
#define BFA_LINK_UP_BIT              3u
#define BFA_LINK_PEER_DOWN_BIT       4u
#define BFA_LINK_CLEANUP_BIT         5u

/* ERROR CAPTURE */
#define BFA_ERR_CLASS_DECODE     0u
#define BFA_ERR_CLASS_ACCESS     1u
#define BFA_ERR_CLASS_SYNC       2u
#define BFA_ERR_CLASS_CONFIG     3u
#define BFA_ERR_CLASS_PROTOCOL   4u
#define BFA_ERR_CLASS_PEER       5u
#define BFA_NUM_ERR_CLASSES      5u
#define BFA_NUM_ERR_CLASSES_DUAL_DIE  6u

/* The PEER class bit exists only with a peer die, and is reserved on a single die */
#define BFA_ERR_STATUS_CLASS_MASK          0x1Fu
#define BFA_ERR_STATUS_CLASS_MASK_DUAL_DIE 0x3Fu

/* Writing 1 to the valid bit clears the record */
#define BFA_ERR_INFO_CLASS_SHIFT     0u
#define BFA_ERR_INFO_CLASS_MASK      0x7u
#define BFA_ERR_INFO_CODE_SHIFT      8u
#define BFA_ERR_INFO_CODE_MASK       0xFu
#define BFA_ERR_INFO_SOURCE_SHIFT    16u
#define BFA_ERR_INFO_SOURCE_MASK     0xFFu
#define BFA_ERR_INFO_VALID_BIT       31u
#define BFA_ERR_ADDR_HIGH_MASK       0xFFFu

#define BFA_ERR_DECODE_READ          0u
#define BFA_ERR_DECODE_WRITE         1u

#define BFA_ERR_ACCESS_BURST_RULE    1u
#define BFA_ERR_ACCESS_ATOMIC_SIZE   2u
#define BFA_ERR_ACCESS_ATOMIC_ALIGN  3u
#define BFA_ERR_ACCESS_ATOMIC_BURST  4u
#define BFA_ERR_ACCESS_ATOMIC_TYPE   5u
#define BFA_ERR_ACCESS_SYNC_ATOMIC   6u
#define BFA_ERR_ACCESS_SYNC_WRITE    7u
#define BFA_ERR_ACCESS_SYNC_READ     8u

#define BFA_ERR_CONFIG_UNMAPPED      1u
#define BFA_ERR_CONFIG_READ_ONLY     2u
#define BFA_ERR_CONFIG_BUSY          3u
#define BFA_ERR_CONFIG_BAD_VALUE     4u

#define BFA_ERR_PROTOCOL_DATA_NOT_ACQUIRING  1u
#define BFA_ERR_PROTOCOL_DATA_DUPLICATE      2u
#define BFA_ERR_PROTOCOL_DATA_BAD_TRACKER    3u
#define BFA_ERR_PROTOCOL_SECOND_SNOOP        4u

#endif
