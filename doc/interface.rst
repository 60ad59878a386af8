Samarkand-PAE interface specification
=====================================

Samarkand-PAE computes paged grouped-query attention for one KV head per job. You place descriptors in rings in memory and announce them through APB doorbells. The engine reads the K and V pages of the job's token range through two AXI4 read ports, computes the attention of up to 64 query rows with an online softmax and FP32 accumulation, writes BF16 output rows and an FP32 log-sum-exp per row through its AXI4 write port, and then writes a completion record and raises an interrupt. This document gives everything you see at the ports and in memory, so that a model and tests can be written from it alone.

The block has one clock (``clk``, 360 MHz on ASAP7) and one synchronous active-low reset (``rst_n``).

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Effect
   * - LANES
     - 64, 128, 256, 512
     - 512
     - BF16 multiply-accumulates per cycle
   * - MAX_HEAD_DIM
     - 64, 128, 256
     - 256
     - largest head dimension a slot may select
   * - MAX_BURSTS
     - 1 to 8
     - 8
     - KV bursts in flight per read port
   * - BTC_ENTRIES
     - 16 to 256, power of two
     - 256
     - block-table cache entries (4-way)


Two builds are shipped: the default build and the smallest build (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16). Every build produces bit-identical results for every job it accepts; only throughput differs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - clk
     - in
     - 1
     - clock
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - apb_psel
     - in
     - 1
     - APB4 select
   * - apb_penable
     - in
     - 1
     - APB4 enable
   * - apb_pwrite
     - in
     - 1
     - APB4 write
   * - apb_paddr
     - in
     - 12
     - byte address
   * - apb_pwdata
     - in
     - 32
     - write data
   * - apb_pstrb
     - in
     - 4
     - write strobes
   * - apb_pprot
     - in
     - 3
     - ignored
   * - apb_prdata
     - out
     - 32
     - read data
   * - apb_pready
     - out
     - 1
     - ready
   * - apb_pslverr
     - out
     - 1
     - error: unmapped address
   * - axi_r0_arid, axi_r0_araddr, axi_r0_arlen, axi_r0_arsize, axi_r0_arburst, axi_r0_arlock, axi_r0_arcache, axi_r0_arprot, axi_r0_arvalid
     - out
     - 4, 64, 8, 3, 2, 1, 4, 3, 1
     - read port 0 address channel
   * - axi_r0_arready
     - in
     - 1
     - \
   * - axi_r0_rid, axi_r0_rdata, axi_r0_rresp, axi_r0_rlast, axi_r0_rvalid
     - in
     - 4, 512, 2, 1, 1
     - read port 0 data channel
   * - axi_r0_rready
     - out
     - 1
     - \
   * - axi_r1_*
     - \
     - \
     - read port 1, the same signals as read port 0
   * - axi_w_awid, axi_w_awaddr, axi_w_awlen, axi_w_awsize, axi_w_awburst, axi_w_awlock, axi_w_awcache, axi_w_awprot, axi_w_awvalid
     - out
     - 4, 64, 8, 3, 2, 1, 4, 3, 1
     - write address channel
   * - axi_w_awready
     - in
     - 1
     - \
   * - axi_w_wdata, axi_w_wstrb, axi_w_wlast, axi_w_wvalid
     - out
     - 512, 64, 1, 1
     - write data channel
   * - axi_w_wready
     - in
     - 1
     - \
   * - axi_w_bid, axi_w_bresp, axi_w_bvalid
     - in
     - 4, 2, 1
     - write response channel
   * - axi_w_bready
     - out
     - 1
     - \
   * - irq
     - out
     - 1
     - level interrupt


AXI use
~~~~~~~

Every burst is INCR with size 6 (64-byte beats), at most 64 beats long, and never crosses a 4 KiB boundary. ARCACHE and AWCACHE are 4'b0011, PROT is 3'b000 and LOCK is 0. Data is little-endian: byte ``k`` of a beat is ``data[8k+7:8k]``. The engine keeps RREADY and BREADY high from the first clock edge after reset, because it reserves buffer space before it issues a read. A response with RRESP or BRESP other than OKAY is an error of the job that issued the transaction.

.. list-table::
   :header-rows: 1

   * - Port
     - ID
     - Class
     - Ordering
   * - read 0
     - 0 to MAX_BURSTS - 1
     - K plane bursts
     - any order between IDs
   * - read 1
     - 0 to MAX_BURSTS - 1
     - V plane bursts
     - any order between IDs
   * - read 0
     - 14
     - control reads: descriptors, block-table lines, Q, new rows
     - in order
   * - read 1
     - 15
     - copy reads for copy and compress commands
     - in order
   * - write
     - 0
     - output rows and LSE
     - \
   * - write
     - 1
     - completion records
     - \
   * - write
     - 2
     - appended K and V rows
     - \
   * - write
     - 3
     - copy and compress output
     - \


The memory may return responses of different IDs in any order, and it may hold RVALID, BVALID, ARREADY, AWREADY and WREADY low for any time.

Registers
---------

APB timing: every access has exactly one wait state (PREADY low in the first access-phase cycle, high in the second). A read returns the register state of its first access-phase cycle, that is the state left by the edge two before the one that ends its transfer. During reset (see Reset) PREADY is low. PSLVERR is raised (with PREADY) for every address not listed below (including unlisted offsets inside a ring or slot block); such a read returns 0 and such a write changes nothing. An address with bits [1:0] not zero also raises PSLVERR. Writes to read-only registers are ignored without error, and write-only registers read 0. PSTRB is honoured per byte on every written register except COMMIT, which commits on any write. Reserved bits read 0. When the engine sets a status bit in the same cycle as a write clears it, the bit stays set.

Global registers:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x534B5041
     - \
   * - 0x004
     - PARAMS
     - RO
     - [3:0] log2(LANES), [11:8] log2(MAX_HEAD_DIM), [19:16] MAX_BURSTS, [27:24] log2(BTC_ENTRIES)
     - build
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE: descriptor fetch and dispatch enabled. Clearing it stops new dispatch; jobs already dispatched finish.
     - 0
   * - 0x00C
     - STATUS
     - RO
     - [0] IDLE: no descriptor read outstanding, no job-table entry in use, nothing in flight on any AXI port
     - \
   * - 0x010
     - KV_BASE_LO
     - RW
     - [31:6] bits 31:6 of the frame base (bits 5:0 read 0)
     - 0
   * - 0x014
     - KV_BASE_HI
     - RW
     - bits 63:32
     - 0
   * - 0x018
     - FRAME_SHIFT
     - RW
     - [5:0] log2 of the frame size in bytes (frame i at KV_BASE + (i << FRAME_SHIFT); V plane at half the frame)
     - 13
   * - 0x020
     - IRQ_STATUS
     - W1C
     - [0] COMPLETION (a record write ended and CRING_TAIL advanced), [1] ERROR (a record with a status other than success was written, or a record write returned an error response), [7:4] DRAINED (ring q finished its drain)
     - 0
   * - 0x024
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
     - 0
   * - 0x028
     - ERR_INFO
     - RO
     - [7:0] status and [9:8] queue of the last record that raised ERROR: the record's status, or 8 (record lost) when its write returned an error response. [23:16] the lost record's own status (0 otherwise)
     - 0
   * - 0x02C
     - ERR_TAG
     - RO
     - [15:0] tag and [31:16] ring_index of that record
     - 0
   * - 0x030
     - ERR_SLOT
     - RO
     - [15:0] completion-ring index of the last lost record (the slot that holds no valid record)
     - 0

``irq`` is high while (IRQ_STATUS & IRQ_ENABLE) != 0.

Descriptor rings, q = 0..3, block at 0x100 + 0x20*q:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - +0x00
     - BASE_LO
     - RW
     - [31:6] (64-byte aligned)
     - 0
   * - +0x04
     - BASE_HI
     - RW
     - \
     - 0
   * - +0x08
     - SIZE
     - RW
     - [4:0] log2 of the entry count, 1..16 (0 acts as 1, larger acts as 16)
     - 4
   * - +0x0C
     - HEAD
     - RO
     - [15:0] index of the oldest descriptor not yet dispatched or completed (descriptors read ahead are neither). HEAD stays below 2^SIZE as it moves. A SIZE change leaves it as it is, so it can read at or above the new 2^SIZE until it next moves
     - 0
   * - +0x10
     - TAIL
     - RW
     - [15:0] doorbell: index one past the last announced descriptor
     - 0
   * - +0x14
     - WEIGHT
     - RW
     - [7:0] consecutive dispatches the ring may take in weighted round-robin (0 acts as 1)
     - 1
   * - +0x18
     - CTRL
     - RW
     - [0] PAUSE: no dispatch from this ring. [1] DRAIN: write 1 to request a drain, reads 1 while draining. [2] ABORT: write 1 to abort, reads 1 while aborting
     - 0
   * - +0x1C
     - STATUS
     - RO
     - [0] PAUSED, [1] DRAINING, [2] ABORTING, [3] EMPTY (HEAD == TAIL)
     - \

Ring indices wrap at 2^SIZE. Descriptor i is at BASE + 64*i. The ring is empty when HEAD == TAIL; the host must keep at most 2^SIZE - 1 descriptors announced. BASE and SIZE may be changed only while the ring is empty.
The engine reads descriptors ahead of dispatch, so that a ring whose turn comes has a checked descriptor ready. A ring holds at most DESC_AHEAD = 3 descriptors that are read or being read and not yet dispatched or completed, the one at HEAD included. It reads only announced descriptors (from HEAD up to TAIL, modulo the ring size), each exactly once, in ring order. It stops reading ahead while CTRL.ENABLE is clear, except for the descriptors that an abort must complete. BASE and SIZE are taken when a read is issued, so a change made while the ring is empty applies to the next descriptor read. HEAD and TAIL are compared and used modulo 2^SIZE, so a ring that is empty stays empty after a SIZE change, and its next descriptor is read at index HEAD mod 2^SIZE. Reading ahead never moves HEAD: HEAD moves by one when the descriptor at HEAD is dispatched, or completed without dispatch (rejected, aborted or unreadable), and every validation check of Validation, the generation check included, is made at dispatch. A descriptor whose read returns an error completes with tag 0 and bus error when it reaches HEAD, and the ring goes on with the next one.

Weighted round-robin starts at ring 0 after reset and passes the turn to the next ring in index order that has a dispatchable head. A head is dispatchable once it has been read and checked, while its ring may dispatch (CTRL.ENABLE set, PAUSE clear, not held by a drain or by an append it must wait for) and a job-table entry and the resource it needs are free: a context for an attention job, the command engine for a copy or compress, and the walker's invalidation input for an invalidation. It stays dispatchable during the two cycles in which a descriptor read ahead is checked at HEAD and while the previous attention job is handed to its context. A ring keeps its turn for WEIGHT consecutive dispatches, or until it has no dispatchable head. A descriptor completed at HEAD without dispatch (rejected, aborted or unreadable) counts as one of these dispatches. When every ring has independent attention descriptors announced (valid, with no new rows on a sequence, layer and KV head that another job has in flight), each ring's share of the dispatches stays within 5 percentage points of its weight over the sum of the weights, also with jobs of a single page.

Drain: the tail at the drain request is recorded; descriptors up to it are processed and completed (records written); then PAUSE is set, DRAINING clears and DRAINED[q] is raised. During a drain, nothing beyond the recorded tail is dispatched, although it may be read ahead. A CTRL write takes its PAUSE bit as written and its DRAIN request in the same cycle, at the clock edge that ends its APB transfer, so a dispatch at that edge or later follows the written PAUSE bit. The end of a drain clears DRAINING, sets PAUSE and raises DRAINED[q] in IRQ_STATUS at one clock edge. PAUSE stays set when a CTRL write that clears it ends at that edge or at the next one. A drain whose ring has PAUSE set, whether PAUSE was written before the drain request, with it or after it, dispatches nothing while PAUSE is set and ends only in a cycle with PAUSE clear, once every descriptor up to its recorded tail has completed. This holds also when an abort completes every descriptor up to its tail in the meantime: the drain then ends as soon as PAUSE is cleared, sets PAUSE again and raises DRAINED[q], so a descriptor announced after the abort stays held.

Abort: the tail at the abort request is recorded; every dispatched job of the ring is terminated and completes with status aborted once nothing of it is in flight; every descriptor from HEAD up to the recorded tail is completed with status aborted without dispatch, with the tag of the descriptor as read (ahead or after the request), and a descriptor that cannot be read completes with bus error. Each of them completes exactly once. Descriptors announced after the request are processed normally. An attention job is terminated when the abort request arrives before the last write response of its outputs, LSE and new rows, also when every write has already been issued, and its record then has status aborted. A job whose last write response came at least 16 cycles before the abort request completes with its own status, and within those 16 cycles either status can be reported. A job that has already failed keeps its own status. The abort request arrives at the clock edge that ends its APB transfer. Copy, compress and invalidate commands dispatched at that edge or earlier run to completion and complete with their own status. Descriptors are completed as aborted even while the ring is paused or CTRL.ENABLE is clear. A rejected descriptor (bad descriptor, stale slot) is completed only when it could have been dispatched, so PAUSE and CTRL.ENABLE hold it back. After reset STATUS.IDLE and every ring's STATUS.EMPTY read 1.

Completion ring, block at 0x200:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x200
     - CRING_BASE_LO
     - RW
     - [31:6]
     - 0
   * - 0x204
     - CRING_BASE_HI
     - RW
     - \
     - 0
   * - 0x208
     - CRING_SIZE
     - RW
     - [4:0] log2 of the entry count, 1..16
     - 4
   * - 0x20C
     - CRING_HEAD
     - RW
     - [15:0] host consumer index: the next record the host will read
     - 0
   * - 0x210
     - CRING_TAIL
     - RO
     - [15:0] index of the next record the engine writes
     - 0

Record i is at BASE + 32*i. The ring is full when (TAIL + 1) mod 2^SIZE == HEAD; a full ring holds records back (nothing is overwritten).

Counters, block at 0x300 (RO, 32-bit wrapping, cleared by reset and by writing 1 to COUNTER_CLEAR):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x300
     - CYCLES
     - cycles while CTRL.ENABLE is set
   * - 0x304
     - R0_BEATS
     - R beats on read port 0
   * - 0x308
     - R1_BEATS
     - R beats on read port 1
   * - 0x30C
     - W_BEATS
     - W beats
   * - 0x310
     - JOBS_DONE
     - record writes ended, with or without an error response
   * - 0x314
     - JOBS_FAILED
     - record writes ended with a non-success status in the record or an error response, each counted once
   * - 0x318
     - BTC_HITS
     - block-table cache hits
   * - 0x31C
     - BTC_MISSES
     - block-table cache misses
   * - 0x320
     - FENCE_LAST
     - cycles from the start to the end of the last invalidation
   * - 0x324
     - FENCE_MAX
     - largest FENCE_LAST since the last clear
   * - 0x328
     - RECORDS_LOST
     - record writes ended with an error response
   * - 0x33C
     - COUNTER_CLEAR
     - WO, write 1 to clear every counter


Configuration slots, s = 0..7, block at 0x400 + 0x40*s. Offsets 0x00 to 0x18 are the shadow copy (read back as written); COMMIT copies the shadow to the active copy used by dispatch and increments GENERATION.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - +0x00
     - CFG
     - RW
     - [1:0] HEAD_DIM (0: 64, 1: 128, 2: 256), [7:4] GROUP - 1, [9:8] PAGE (0: 16, 1: 32, 2: 64 tokens), [12] FP8 (KV format: 0 BF16, 1 FP8 E4M3), [16] CAUSAL
     - 0x00000001
   * - +0x04
     - WINDOW
     - RW
     - [31:0] sliding-window size W in tokens, 0 = no window
     - 0
   * - +0x08
     - SCORE_SCALE
     - RW
     - FP32 softmax scale times log2(e)
     - 0x3F800000
   * - +0x0C
     - K_SCALE
     - RW
     - FP32 dequantization scale of K (FP8 slots)
     - 0x3F800000
   * - +0x10
     - V_SCALE
     - RW
     - FP32 dequantization scale of V (FP8 slots)
     - 0x3F800000
   * - +0x14
     - K_INV_SCALE
     - RW
     - FP32 quantization factor of K (normally 1/K_SCALE)
     - 0x3F800000
   * - +0x18
     - V_INV_SCALE
     - RW
     - FP32 quantization factor of V
     - 0x3F800000
   * - +0x1C
     - COMMIT
     - WO
     - any write: active = shadow, GENERATION += 1 (16-bit, wraps)
     - \
   * - +0x20
     - GENERATION
     - RO
     - [15:0] active generation
     - 0

A commit takes effect at the clock edge that ends its APB transfer (the edge that samples PSEL, PENABLE and PREADY high). A dispatch at that edge or earlier uses the old configuration and generation, and a dispatch at a later edge uses the new ones. A dispatch takes the active configuration and generation of one cycle together, so a job never sees a half-committed slot. With the engine otherwise idle (a single announced descriptor on an empty engine, no new rows, and the job's block-table line already cached), an attention job's Q read is offered on AR of port 0 exactly DISPATCH_TO_Q = 9 cycles after its dispatch edge (the ninth edge after the dispatch edge is the first that samples its ARVALID high), so you can place a commit against a dispatch from the ports.


Memory structures
-----------------

Every structure is little-endian. Word ``n`` of a structure is bytes ``4n`` to ``4n+3``.

Descriptors
~~~~~~~~~~~

A descriptor is 64 bytes (one beat), 64-byte aligned in its ring. Word 0 bits [7:0] hold the opcode.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
   * - 1
     - attention
   * - 2
     - copy
   * - 3
     - compress
   * - 4
     - invalidate by sequence
   * - 5
     - invalidate all


Every other opcode completes with status bad descriptor.

Attention descriptor:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - opcode
     - 1
   * - 0
     - 10:8
     - slot
     - configuration slot
   * - 0
     - 31:16
     - generation
     - slot generation the host expects
   * - 1
     - 15:0
     - tag
     - returned in the completion record
   * - 1
     - 31:16
     - sequence
     - sequence ID
   * - 2
     - 7:0
     - layer
     - layer
   * - 2
     - 15:8
     - kv_head
     - KV head
   * - 2
     - 20:16
     - qtok
     - query tokens, 1 to 16
   * - 2
     - 28:24
     - new_rows
     - new K/V rows appended by this job, 0 to 16
   * - 3
     - 31:0
     - start
     - first token of the range
   * - 4
     - 31:0
     - end
     - one past the last token of the range
   * - 5
     - 31:0
     - qpos0
     - position of query token 0
   * - 6, 7
     - 63:0
     - q_addr
     - query rows, 64-byte aligned
   * - 8, 9
     - 63:0
     - out_addr
     - output rows, 64-byte aligned
   * - 10, 11
     - 63:0
     - lse_addr
     - LSE array, 64-byte aligned
   * - 12, 13
     - 63:0
     - bt_addr
     - block table, 64-byte aligned
   * - 14, 15
     - 63:0
     - new_addr
     - new K rows followed by new V rows, 64-byte aligned


Copy and compress descriptor:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - opcode
     - 2 (copy) or 3 (compress)
   * - 0
     - 10:8
     - slot
     - compress only: slot giving head dimension and page size
   * - 0
     - 31:16
     - generation
     - compress only: expected slot generation
   * - 1
     - 15:0
     - tag
     - \
   * - 3
     - 31:0
     - src_page
     - source frame index
   * - 4
     - 31:0
     - dst_page
     - destination frame index
   * - 5
     - 11:0
     - k_lines
     - copy only: 64-byte lines of the K plane to copy
   * - 5
     - 27:16
     - v_lines
     - copy only: 64-byte lines of the V plane to copy


Invalidate descriptors use word 0 bits [7:0] (4 or 5), word 1 bits [15:0] (tag) and, for invalidate by sequence, word 1 bits [31:16] (sequence). Fields not listed are reserved: write them as 0; the engine ignores them.

Completion record
~~~~~~~~~~~~~~~~~

A record is 32 bytes, written as one beat with 32 byte strobes.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - tag
     - the descriptor's tag (0 when the descriptor could not be read)
   * - 0
     - 23:16
     - status
     - status code
   * - 0
     - 25:24
     - queue
     - ring the descriptor came from
   * - 1
     - 15:0
     - ring_index
     - the descriptor's index in its ring
   * - 2
     - 31:0
     - cycles
     - cycles from dispatch until the completion writer hands the record to the write master, saturating (see Failed and aborted jobs)
   * - 3
     - 1:0
     - result_format
     - compress: format written (0 BF16, 2 compressed). Word 3 is 0 for every other command, and unspecified for a compress that fails
   * - 3
     - 15:4
     - k_lines
     - compress: K plane length in 64-byte lines
   * - 3
     - 27:16
     - v_lines
     - compress: V plane length in 64-byte lines
   * - 4, 5
     - 63:0
     - masked_rows
     - attention: bit r set when row r had no unmasked token. 0 for copy, compress and invalidate commands
   * - 6, 7
     - \
     - reserved
     - 0


Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised when
   * - 0
     - success
     - \
   * - 1
     - aborted
     - the job's ring was aborted while the job was queued or running
   * - 2
     - stale slot
     - the descriptor's generation differs from the slot's active generation at dispatch
   * - 3
     - bad descriptor
     - unknown opcode, or a field out of range (see Validation)
   * - 4
     - invalid translation
     - a block-table entry the job needs is invalid after a fresh walk
   * - 5
     - format mismatch
     - an entry's format does not suit the slot, or an append meets a compressed page
   * - 6
     - decode error
     - a compressed plane needs a word beyond its length
   * - 7
     - bus error
     - a read or write of the job returned an error response, or the descriptor could not be read
   * - 8
     - record lost
     - reported in ERR_INFO only: the write of the record returned an error response


Validation
~~~~~~~~~~

The checks run at dispatch in this order, and the first that fails gives the status. An unknown opcode gives bad descriptor. For attention and compress, a generation that differs from the slot's GENERATION gives stale slot. Then every remaining check gives bad descriptor. Attention: qtok is 0 or above 16, GROUP times qtok is above 64, start is above end, new_rows is above 16, new_rows is not 0 and the new rows (positions qpos0 to qpos0 + new_rows - 1) are not all inside [start, end), the slot's HEAD_DIM or PAGE code is reserved or the head dimension is above MAX_HEAD_DIM, or an address is not 64-byte aligned. Copy: k_lines or v_lines is above half a frame. Compress: the slot's codes are reserved or the head dimension is above MAX_HEAD_DIM.

Block table and frames
~~~~~~~~~~~~~~~~~~~~~~

A block table belongs to one sequence, layer and KV head, and the attention descriptor gives its address. Entry ``b`` is 8 bytes at ``bt_addr + 8b`` and describes logical block ``b``, which holds tokens ``b*P`` to ``b*P + P - 1`` for page size P.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - valid
     - the entry may be used
   * - 2:1
     - format
     - 0 BF16, 1 FP8 E4M3, 2 compressed BF16, 3 reserved
   * - 39:8
     - page
     - physical frame index
   * - 51:40
     - k_lines
     - compressed K plane length in 64-byte lines
   * - 63:52
     - v_lines
     - compressed V plane length in 64-byte lines


Frame ``i`` starts at ``KV_BASE + (i << FRAME_SHIFT)``. The K plane starts at the frame, the V plane at half the frame. You choose FRAME_SHIFT so that half a frame holds a raw plane of the largest head dimension and page size in use.

Query, output, LSE and new rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Query row ``r = u*G + h`` belongs to query token ``u`` (0 to qtok - 1) and head ``h`` (0 to G - 1) of the group, so a job has ``R = G * qtok`` rows. Query token ``u`` has position ``qpos0 + u``. Row ``r`` of Q is D BF16 values at ``q_addr + 2rD``, and row ``r`` of the output is D BF16 values at ``out_addr + 2rD``. The LSE of row ``r`` is an FP32 value at ``lse_addr + 4r``. Attention jobs issue their Q reads in dispatch order, so the order of Q reads on read port 0 shows the dispatch order. Unless the job fails or is aborted first, the engine reads the Q rows of every row 0 to R - 1 of each attention job that passes validation, rows that turn out fully masked and jobs with ``start == end`` included, as the 64-byte lines from q_addr up to ``q_addr + 2RD`` rounded up to a line, and nothing else of that area. New K row ``i`` is D BF16 values at ``new_addr + 2iD``, new V row ``i`` at ``new_addr + 2(new_rows + i)D``, and both belong to position ``qpos0 + i``.

Page formats
------------

A plane holds P tokens of D elements. Element ``e = t*D + d`` is dimension ``d`` of token ``t``.

BF16
~~~~

Element ``e`` is the BF16 value at byte ``2e`` of the plane. A plane is ``2PD`` bytes.

FP8 E4M3
~~~~~~~~

Element ``e`` is the OCP FP8 E4M3 value at byte ``e`` of the plane. A plane is ``PD`` bytes. The value converts to BF16 exactly. The K scale is folded into the score scale and the V scale into the normalization (see Arithmetic). When a job on an FP8 slot appends rows, each BF16 value ``v`` is stored as ``e4m3(fp32(v) * inv_scale)`` with the slot's K_INV_SCALE or V_INV_SCALE, rounded to nearest-even, saturating finite and infinite values to 448 in magnitude, and storing NaN as 0x7F.

Compressed BF16
~~~~~~~~~~~~~~~

A compressed plane holds the same BF16 elements as a BF16 plane in a lossless code. The plane is split into 32 lanes. Element ``e`` belongs to lane ``e mod 32`` at step ``e div 32``, so every lane has ``n = PD/32`` steps.

For each element, the lane codes the delta of the 8-bit exponent field ``E`` and then stores the raw byte of sign and mantissa (``{sign, mantissa[6:0]}``). The delta is ``d = (E - E_prev) mod 256`` read as a signed byte, with ``E_prev`` starting at 127 and then the exponent of the lane's previous element. It is mapped to ``M = 2d`` for ``d >= 0`` and ``M = -2d - 1`` otherwise, so M is 0 to 255.

The Rice parameter of step ``t`` is ``k = min{k : N * 2^k >= A}``, capped at 7, computed from running sums ``A`` and ``N`` as they stood after step ``t - 2`` (steps 0 and 1 use the starting values ``A = 4``, ``N = 1``). After each element ``A = A + M``; then, if ``N`` equals 64, ``A`` and ``N`` are halved (shifted right by one); then ``N = N + 1``. With ``q = M >> k``, the code is ``q`` one bits, a zero bit and the low ``k`` bits of M when ``q < 8``, or eight one bits followed by M in 8 bits when ``q >= 8``. The raw byte follows the code. Every element therefore takes 9 to 24 bits.

Each lane writes its bits most significant bit first into 32-bit words: the first bit of the lane is bit 31 of its first word. The words of all lanes are interleaved into one stream in the order a decoder takes them. First every lane takes two words, as two rounds in lane order (words 0 to 31 are the first words of lanes 0 to 31, words 32 to 63 the second words). Then at each step ``t`` from 1 to ``n - 2``, lane ``j`` takes one more word when ``L(t-1) + 32 r(t-1) < 72``, where ``L(t)`` is the number of unread bits the lane holds at the start of step ``t`` and ``r(t)`` is 1 when the lane took a word at step ``t`` (``L(0) = 64``, ``r(0) = 0``, and ``L(t+1) = L(t) + 32 r(t) - len(t)`` with ``len(t)`` the code length of the lane's element at step ``t``). The words taken at one step follow in lane order. A lane keeps taking words by this rule after its own bits have run out, and the encoder fills those words with zeros. Word ``w`` of the stream is the little-endian 32-bit word at byte ``4w`` of the plane. The stream is padded with zero bytes to a multiple of 64 bytes, and its length in 64-byte lines is the entry's k_lines or v_lines.

A decoder that needs a word beyond the plane's length stops the job with decode error. The compress command writes the raw BF16 page instead, and reports BF16, when either plane's stream would be longer than the raw plane.

The code follows the treatment of Golomb and Rice codes for geometric sources, and of choosing the code parameter from running sums as in the JPEG-LS context update, in the reference document "Reversible image compression" (sections on Golomb-Rice coding and adaptive parameter selection).

Arithmetic
----------

The arithmetic is defined bit for bit in the companion document Arithmetic (``doc/arithmetic.rst``): number formats and FP32 rules, the adder trees, exp2, log2 and the reciprocal with their tables, FP8 conversion and quantization, the attention datapath in operation order, and the engine error bound that the accuracy tests use.

Job semantics
-------------

Attention
~~~~~~~~~

A job of slot ``s`` uses the slot's active configuration at dispatch: head dimension D, group size G, page size P, KV format, causal flag, window W and the FP32 scales. Its token range is ``[start, end)``. The engine reads logical blocks ``start/P`` to ``(end-1)/P``. Token ``pos`` of the range is element row ``pos mod P`` of the page of logical block ``pos/P``.

Token ``pos`` is masked for row ``r`` (query token ``u``) when it lies outside ``[start, end)``, when the slot is causal and ``pos > qpos0 + u``, or when ``W`` is not 0 and ``pos + W <= qpos0 + u``. Every other token contributes. Masked tokens never affect a result, whatever their data (NaN and infinity patterns included).

The slot's KV format must suit every entry the job reads: a BF16 slot reads BF16 and compressed entries, an FP8 slot reads FP8 entries. Any other entry format fails the job with format mismatch. Before it fails, the job may read planes of such a page in the layout of the entry's format, and in the BF16 layout for the reserved format 3.

For every row the engine writes D BF16 outputs and the LSE. A row whose running maximum is still minus infinity at the end (no contributing token, or every contributing score is minus infinity) writes +0 outputs and an LSE of minus infinity (0xFF800000), and sets bit ``r`` of masked_rows. A job with ``start == end`` reads no page, and every row is such a row. Its outputs do not depend on Q, so its record can be written before its Q read is issued or returns. The data of that read and any error response to it are then discarded, so you can reuse the Q buffer at the record, but the read can still appear on the bus after it. Rows R to 63 are not written.

The engine processes every 16-token tile (tokens ``16j`` to ``16j + 15``) that holds at least one token of ``[start, end)``, in increasing position order. It reads a BF16 or FP8 plane only for the 64-byte beats that hold tokens of ``[start, end)``, and a compressed plane whole, up to its line count (one line when the count is 0). Positions are compared exactly: ``qpos0 + u``, ``pos + W``, ``qpos0 + new_rows`` and the end of a logical block (``block * P + P``, which is 2^32 for the last block of the field) are computed without wrapping.

The score factor ``c`` of a job is the slot's SCORE_SCALE for a BF16 slot and the FP32 product SCORE_SCALE x K_SCALE (rounded as in Arithmetic) for an FP8 slot. The V factor is 1.0 for a BF16 slot and V_SCALE for an FP8 slot. K_INV_SCALE and V_INV_SCALE are used only to quantize appended rows on FP8 slots.

New rows
~~~~~~~~

A job with new_rows above 0 appends new K and V rows at positions ``qpos0`` to ``qpos0 + new_rows - 1``. The engine reads them from new_addr, writes them into the K and V planes of their pages (BF16 values for BF16 slots, quantized E4M3 values for FP8 slots) through the job's own block table, and uses them for the job's own attention, exactly as a later job will read them back. New rows may straddle a page boundary. A page that receives new rows must be BF16 or FP8 in the format of the slot; a compressed page fails the job with format mismatch.

Copy and compress
~~~~~~~~~~~~~~~~~

Copy writes k_lines lines of the source frame's K plane and v_lines lines of its V plane to the same offsets of the destination frame. Compress reads the raw BF16 planes of the source frame (size from the slot's D and P), writes the compressed planes to the destination frame and reports the result format and line counts in the record, or writes the raw planes and reports BF16 when compression does not pay.

Failed and aborted jobs
~~~~~~~~~~~~~~~~~~~~~~~

Every descriptor completes exactly once, with one record. The cycles field counts from dispatch until the completion writer hands the record to the write master, which happens only after every write of the job has its write response. A record that then waits behind other clients' bursts for the AXI write channel does not count that wait, because the record's data is fixed when it is handed over. When a job meets several errors, its status is that of the first one detected, and which one that is depends on timing. A descriptor that cannot be read completes with tag 0 and bus error. A record write that returns an error response still advances CRING_TAIL, counts once in JOBS_DONE and once in JOBS_FAILED, raises COMPLETION and ERROR, counts once in RECORDS_LOST, and sets ERR_INFO to status 8 (record lost) with the record's queue and its own status, ERR_TAG to its tag and ring_index, and ERR_SLOT to the completion-ring index it was written to. That slot holds no valid record, and RECORDS_LOST tells you how many were lost since the last clear. A compress command that falls back to raw planes reports result_format 0 and k_lines and v_lines equal to the raw plane length (2PD/64). A failed or aborted attention job stops issuing reads and writes. A read or write of the job whose address has not been offered on AR or AW (VALID raised) when the engine learns of the failure (an error response, a decode error, an invalid translation, a format mismatch or the abort) is never issued. An address already offered stays offered until its handshake, as AXI requires, and only the bursts whose address handshake has completed return their data or responses. The engine learns of an error response within a few cycles of taking it, and the top-level cases allow 64 cycles. It learns of an abort within 16 cycles of the edge that ends the ABORT write, also while an address of the job waits for AWREADY or ARREADY. Its output and LSE buffers hold unspecified data (some rows may have been written). Its new rows may or may not have been written to their pages; you must treat them as not appended and run the step again. Its record is written only when none of its data reads (K and V bursts, new rows) and none of its writes is in flight. A block-table line read or a Q read issued for it may still return after the record, and is discarded. Other jobs, including the other context's job, are never affected.

A copy or compress command fails only with bus error, and stops by the same rule: once the engine learns of an error response to one of its reads or writes, no read or write of the command whose address has not been offered is issued (a write burst whose address was offered gets all its data beats), and its record is written only when none of its reads and writes is in flight. The destination frame then holds unspecified data.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Where requests meet
     - Outcome
   * - Two jobs on one sequence, layer and KV head, the first with new rows
     - The second job is not dispatched until every append write of the first has its write response, even when the first job's attention has finished. The second job therefore sees the rows.
   * - Completion after data
     - A record is written only after every write of its job (outputs, LSE, appended rows, copy output) has its write response. The COMPLETION interrupt is raised after the record's own write response.
   * - Abort against bursts in flight
     - An aborted job issues nothing more. Its bursts already issued complete on the bus (a write burst whose address was issued gets all its data beats); returning read data is discarded. Its record follows the last response, with status aborted also when only write responses were outstanding at the abort.
   * - Error response against a running copy or compress
     - The command issues no read or write whose address had not been offered when the engine learned of the error. Its record follows the last response of what was issued, and the next command's data never holds beats of the failed one.
   * - Record write against an error response
     - CRING_TAIL advances, COMPLETION and ERROR are raised, ERR_INFO, ERR_TAG and ERR_SLOT name the lost record (status 8), and RECORDS_LOST counts it.
   * - Invalidation against lookups, walks and held translations
     - See Translation and the invalidation fence. Once an invalidation's record is written, no transaction issued by the engine uses a translation older than the invalidation.
   * - Slot commit against dispatch
     - A dispatch takes the active configuration and generation of one cycle together. A commit is seen by dispatches after the edge that ends its APB transfer (see Configuration slots). A queued job whose generation no longer matches fails with stale slot.
   * - Doorbell against prefetch
     - The engine reads descriptor i only after TAIL has passed i. You must write the descriptor to memory, with its write acknowledged, before writing TAIL.
   * - Completion ring full
     - Records wait. Jobs already dispatched continue; dispatch stops when every job-table entry (8) waits for its record.
   * - Rings against each other
     - Dispatch is in ring order within a ring and weighted round-robin between rings. Records may be written in any order, also within a ring: you match them by queue, ring index and tag.
   * - Copy or compress against appends
     - A copy or compress command is not dispatched until every append write of every job dispatched before it has its write response, whether or not the write had been issued.
   * - Copy against attention on the same pages
     - Free: the engine does not order them. You must not overwrite a page a queued or running job reads.
   * - Two jobs writing one output or LSE address
     - Free.


Translation and the invalidation fence
--------------------------------------

The engine caches block-table entries, tagged by sequence, layer, KV head and logical block. A miss reads the 64-byte line of eight entries that holds the entry and installs only the valid entries of that line. A lookup that joins a line read issued before it and is answered by an invalid entry reads the line once more. An invalid entry from a line read issued after the lookup fails the job with invalid translation. You can therefore allocate pages for a growing sequence without invalidating.

The cache holds BTC_ENTRIES entries in BTC_ENTRIES/4 sets of four ways. An entry is placed in the set whose index is the XOR of the low log2(BTC_ENTRIES/4) bits of its block, layer, KV head and sequence. An installed entry takes the lowest free way of its set, or else the way that the set's round-robin pointer names. Only such a replacement moves the pointer, to the next way. A job looks up each logical block of its range once for its reads, and each block that receives its new rows once for its writes. A translation discarded by an invalidation, or answered by an invalid entry after joining an earlier line read, is looked up again. Every lookup counts once in BTC_HITS or BTC_MISSES. A lookup that joins a line read already in flight for another lookup counts as a miss.

An invalidation by sequence removes every cached entry of that sequence (all layers and KV heads); invalidate all removes every entry. The invalidation completes, and its record is written, once every transaction that the engine issued with a translation obtained before the invalidation has its last read beat or write response. Translations held for later use and not yet used are discarded and looked up again, and a plane partly read when the invalidation takes effect continues with a fresh translation. The same holds for the rows of an append partly written to a page: the remaining rows are written with a fresh translation. If the entry's format or compressed length has changed for such a plane, the job fails with format mismatch. A plane counts as partly read from the issue of its first burst until the issue of its last. A plane whose bursts have all been issued is read from its old translation and does not fail when its entry changes.

Host procedures
~~~~~~~~~~~~~~~

You must follow these rules, because the engine cannot see your block tables change:

- To grow a sequence, write the new entry as valid before you announce the job that needs it. No invalidation is needed.
- To change or free a valid entry, rewrite the entry, invalidate by sequence and wait for the invalidation's record before you reuse the old page.
- To move a block table or reuse a sequence ID, wait until every queued or running job that carries the old table address or the old ID has completed, then invalidate by sequence, and announce jobs with the new table or ID only after the invalidation's record, or behind the invalidation on the same ring. A job dispatched before the invalidation takes effect can hit the old cache entries.
- To migrate a page, copy (or compress) it to the new frame and wait for the record, rewrite the entry, invalidate by sequence and wait for that record, then free the old frame. When the page still receives new rows, hold back that sequence's jobs from before the copy until the invalidation completes, and place the copy on the ring that carries the sequence's jobs, behind the last job already announced. A copy on another ring could be dispatched ahead of a queued appending job and miss its row.
- For copy-on-write of a shared prefix page, copy the page to a new frame, wait for the record, point the entry of the sequence that writes at the new frame, and invalidate that sequence before its next append to that block.

Reset
-----

Because the reset is synchronous, the outputs take their reset values at the first rising edge of ``clk`` with ``rst_n`` low. From that edge until ``rst_n`` is sampled high, every VALID and READY output of the AXI ports and PREADY are low, so no port accepts or offers a transfer, and ``irq`` is low. RREADY and BREADY rise at the first edge that samples ``rst_n`` high. Reset sets every register to its reset value, empties the rings (HEAD and TAIL 0, completion TAIL 0), clears the job table, both contexts and every cached translation, and clears the counters. In the first cycle after ``rst_n`` rises, an APB access proceeds normally (one wait state) and a doorbell write takes effect.

The engine does not recognize responses to transactions issued before a reset. You must reset the attached AXI interconnect and memory path together with the engine, so that every outstanding transaction is discarded. To reset the engine alone, clear CTRL.ENABLE, abort the rings or let them finish, wait until STATUS.IDLE reads 1 (nothing in flight on any port), and then assert ``rst_n``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Measured by
   * - Read port utilization, decode with BF16 KV, D=128, G=8, 16-token pages, 1,024-token contexts, eight sequences on two queues, 180-cycle memory latency with reordering across IDs
     - at least 85% of cycles carry a beat on each read port
     - make test (utilization test)
   * - Accuracy against FP64 NumPy attention on the same inputs
     - per-row relative L2 error at most 2^-9, LSE error at most 2^-12 where ``|c| * sum |q[d] k[d]| <= 2^10`` for every score and the context is at most 4,096 tokens
     - make test (accuracy test)
   * - The utilization run with one page in 16 migrated and invalidated
     - utilization at least 75%, outputs bit-identical to the run without migration
     - make test (migration test)
   * - Clock
     - 360 MHz on ASAP7
     - make synth


Utilization is the number of R beats on a port divided by the cycles from the first AR of the run to the last R beat. The per-row relative L2 error is ``||o - o_ref|| / ||o_ref||`` over the D outputs of a row, with ``o_ref`` the FP64 result; the LSE error is ``|lse - lse_ref|`` in natural-log units.

Accuracy
~~~~~~~~

Rounding the exact FP64 result to BF16 already exceeds a per-row relative L2 error of 2^-9 on about 1% of rows at D=128 and 5% at D=64 with Gaussian data, so no BF16 output meets the 2^-9 target on every row. The tests measure the target exactly as stated and report the worst row and the share of rows above 2^-9, and the miss is listed in the known issues. They run on the default build with 1,024-token contexts at D=64, 128 and 256, with G=16 and four query tokens at positions 1,020 to 1,023 and no mask, so that every row takes all 64 tiles. Each head dimension runs on Gaussian data and on Gaussian data with one channel scaled by 6 in K and 20 in V, with 256, 192 and 128 rows per case at D=64, 128 and 256. Q, K and V are standard normal at the default score scale, well inside the domain of the LSE figure. A second check bounds the engine's own error: the per-row relative L2 distance between the engine's output and the FP64 result rounded to BF16 must stay within the bound derived in Arithmetic.

