// Instruction queue

module lsc_sched_queue
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push_en,
    input  queued_t                  push_entry,
    input  logic    [NumPatches-1:0] push_patches,
    input  logic    [NumPatches-1:0] pop,
    output head_t                    head        [NumPatches],
    output qidx_t                    head_rank   [NumPatches],
    output logic    [      QueueW:0] level,
    output logic                     full
);

  localparam int unsigned PayloadW = $bits(queued_t);
  localparam int unsigned PatchCountW = $clog2(NumPatches + 1);
  localparam int unsigned HeadSlots = 3;
  localparam int unsigned SlotItems = HeadSlots + 2;

  // Payload entries in use and their push order among live entries
  logic    [ QueueDepth-1:0] live;
  logic    [ QueueDepth-1:0] occupied;
  logic    [       QueueW:0] level_held;
  qidx_t                     rank         [QueueDepth];

  // Index queues
  qidx_t                     fifo_mem     [NumPatches] [QueueDepth];
  qidx_t                     fetch_ptr    [NumPatches];
  qidx_t                     wr_ptr       [NumPatches];
  logic    [       QueueW:0] fifo_count   [NumPatches];
  logic    [       QueueW:0] unfetched    [NumPatches];
  qidx_t                     first        [NumPatches];
  qidx_t                     first_next   [NumPatches];

  // Head and look-ahead registers, slot 0 the head
  logic    [  HeadSlots-1:0] slot_valid   [NumPatches];
  qidx_t                     slot_entry   [NumPatches] [ HeadSlots];
  queued_t                   slot_payload [NumPatches] [ HeadSlots];

  // Heads as the grant sees them
  logic    [ NumPatches-1:0] head_valid;
  qidx_t                     head_entry   [NumPatches];
  queued_t                   head_payload [NumPatches];

  // Refill read in flight
  logic                      refill_valid;
  patch_t                    refill_patch;
  qidx_t                     refill_entry;
  patch_t                    refill_next;
  logic                      read_en;
  logic    [ NumPatches-1:0] arrive;
  logic    [ NumPatches-1:0] direct;
  logic    [ NumPatches-1:0] room;
  logic    [ NumPatches-1:0] eligible;
  logic    [  HeadSlots-1:0] kept_valid   [NumPatches];
  qidx_t                     kept_entry   [NumPatches] [ HeadSlots];
  queued_t                   kept_payload [NumPatches] [ HeadSlots];
  patch_t                    read_patch;
  queued_t                   read_data;

  qidx_t                     alloc_idx;
  logic    [ NumPatches-1:0] pop_valid;
  logic    [ NumPatches-1:0] free_by;

  // Entries freed last cycle, applied to the ranks this cycle
  logic    [ NumPatches-1:0] freeing;
  qidx_t                     freeing_entry[NumPatches];
  qidx_t                     freeing_rank [NumPatches];
  logic    [ QueueDepth-1:0] free_mask;
  logic    [PatchCountW-1:0] free_count;
  logic    [       QueueW:0] live_count;

  // Free started entries at patch A
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      pop_valid[p] = pop[p] && head_valid[p];
      free_by[p]   = pop_valid[p] && head_payload[p].patch_a == patch_t'(p);
      head_rank[p] = rank[head_entry[p]];
    end
  end

  // Apply last cycle's frees
  always_comb begin
    free_mask  = '0;
    free_count = '0;
    for (int p = 0; p < NumPatches; p++) begin
      freeing_rank[p] = rank[freeing_entry[p]];
      if (freeing[p]) begin
        free_mask[freeing_entry[p]] = 1'b1;
        free_count += 1'b1;
      end
    end
    occupied = live & ~free_mask;
    live_count = level_held - (QueueW + 1)'(free_count);
    level = live_count;
    full = live_count == (QueueW + 1)'(QueueDepth);
  end

  // Pick the lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int e = QueueDepth - 1; e >= 0; e--) begin
      if (!occupied[e]) begin
        alloc_idx = qidx_t'(e);
      end
    end
  end

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      level_held <= '0;
      freeing <= '0;
      for (int p = 0; p < NumPatches; p++) begin
        freeing_entry[p] <= '0;
      end
    end else begin
      live <= occupied | ((QueueDepth)'(push_en) << alloc_idx);
      level_held <= live_count + (QueueW + 1)'(push_en);
      freeing <= free_by;
      for (int p = 0; p < NumPatches; p++) begin
        freeing_entry[p] <= head_entry[p];
      end
    end
  end

  // Keep the push ranks dense
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < QueueDepth; e++) begin
        rank[e] <= '0;
      end
    end else begin
      for (int e = 0; e < QueueDepth; e++) begin
        logic [PatchCountW-1:0] older_freed;
        older_freed = '0;
        for (int p = 0; p < NumPatches; p++) begin
          if (freeing[p] && freeing_rank[p] < rank[e]) begin
            older_freed += 1'b1;
          end
        end
        if (push_en && alloc_idx == qidx_t'(e)) begin
          rank[e] <= live_count[QueueW-1:0];
        end else begin
          rank[e] <= rank[e] - qidx_t'(older_freed);
        end
      end
    end
  end

  // Payload array
  lsc_ram_1r1w #(
      .Depth(QueueDepth),
      .Width(PayloadW)
  ) u_payload (
      .clk    (clk),
      .wr_en  (push_en),
      .wr_addr(alloc_idx),
      .wr_data(push_entry),
      .rd_en  (read_en),
      .rd_addr(first[read_patch]),
      .rd_data(read_data)
  );

  // Write the index queues
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPatches; p++) begin
      if (push_en && push_patches[p]) begin
        fifo_mem[p][wr_ptr[p]] <= alloc_idx;
      end
    end
  end

  // Move the queue pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPatches; p++) begin
        fetch_ptr[p]  <= '0;
        wr_ptr[p]     <= '0;
        fifo_count[p] <= '0;
        unfetched[p]  <= '0;
      end
    end else begin
      for (int p = 0; p < NumPatches; p++) begin
        logic push_here;
        logic fetch_here;
        push_here  = push_en && push_patches[p];
        fetch_here = read_en && read_patch == patch_t'(p);
        if (push_here) begin
          wr_ptr[p] <= wr_ptr[p] + 1'b1;
        end
        if (fetch_here || direct[p]) begin
          fetch_ptr[p] <= fetch_ptr[p] + 1'b1;
        end
        fifo_count[p] <= fifo_count[p] + (QueueW + 1)'(push_here) - (QueueW + 1)'(pop_valid[p]);
        unfetched[p] <= unfetched[p] + (QueueW + 1)'(push_here && !direct[p]) -
            (QueueW + 1)'(fetch_here);
      end
    end
  end

  // Find patches with a free register slot. A read in flight holds a slot.
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      arrive[p] = refill_valid && refill_patch == patch_t'(p);
      room[p]   = !slot_valid[p][HeadSlots-1] && !(slot_valid[p][HeadSlots-2] && arrive[p]);
    end
  end

  // Pick a patch to refill, in turn
  always_comb begin
    read_en = 1'b0;
    read_patch = '0;
    for (int p = 0; p < NumPatches; p++) begin
      eligible[p] = unfetched[p] != '0 && room[p];
    end
    for (int i = NumPatches - 1; i >= 0; i--) begin
      patch_t candidate;
      candidate = refill_next + patch_t'(i);
      if (eligible[candidate]) begin
        read_en = 1'b1;
        read_patch = candidate;
      end
    end
  end

  // Look up each queue head a cycle ahead. The head index is held in a
  // register to keep the index queue read off the payload read address. It
  // matters only while the queue holds an entry not yet fetched, so it takes
  // the lowest free entry whenever no such entry will be left, and the late
  // push strobe stays out of it.
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      logic fetch_here;
      fetch_here = read_en && read_patch == patch_t'(p);
      if (unfetched[p] == '0 || (fetch_here && unfetched[p] == (QueueW + 1)'(1))) begin
        first_next[p] = alloc_idx;
      end else if (fetch_here) begin
        first_next[p] = fifo_mem[p][fetch_ptr[p]+1'b1];
      end else begin
        first_next[p] = fifo_mem[p][fetch_ptr[p]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPatches; p++) begin
        first[p] <= '0;
      end
    end else begin
      first <= first_next;
    end
  end

  // Load a push straight into the registers when nothing is waiting ahead of it
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      direct[p] = push_en && push_patches[p] && unfetched[p] == '0 && room[p];
    end
  end

  // Show the head from its register alone. A read that lands on an empty
  // queue waits a cycle, because a bypass here lengthens the grant path.
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      head_valid[p]   = slot_valid[p][0];
      head_entry[p]   = slot_entry[p][0];
      head_payload[p] = slot_payload[p][0];
    end
  end

  // Keep the registers, the read data and the push in queue order. The pop
  // comes late from the grant, so it only picks between two finished lists.
  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      logic        [SlotItems-1:0] item_valid;
      qidx_t                       item_entry  [SlotItems];
      queued_t                     item_payload[SlotItems];
      int unsigned                 filled;

      item_valid = {direct[p], arrive[p], slot_valid[p]};
      for (int i = 0; i < HeadSlots; i++) begin
        item_entry[i]   = slot_entry[p][i];
        item_payload[i] = slot_payload[p][i];
      end
      item_entry[HeadSlots]     = refill_entry;
      item_payload[HeadSlots]   = read_data;
      item_entry[HeadSlots+1]   = alloc_idx;
      item_payload[HeadSlots+1] = push_entry;

      filled                    = 0;
      kept_valid[p]             = '0;
      for (int k = 0; k < HeadSlots; k++) begin
        kept_entry[p][k]   = slot_entry[p][k];
        kept_payload[p][k] = slot_payload[p][k];
      end
      for (int i = 0; i < SlotItems; i++) begin
        if (item_valid[i] && filled < HeadSlots) begin
          kept_valid[p][filled]   = 1'b1;
          kept_entry[p][filled]   = item_entry[i];
          kept_payload[p][filled] = item_payload[i];
          filled++;
        end
      end
    end
  end

  // Step the refill read and the head and look-ahead registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_valid <= 1'b0;
      refill_patch <= '0;
      refill_entry <= '0;
      refill_next  <= '0;
      for (int p = 0; p < NumPatches; p++) begin
        slot_valid[p] <= '0;
        for (int k = 0; k < HeadSlots; k++) begin
          slot_entry[p][k] <= '0;
        end
      end
    end else begin
      refill_valid <= read_en;
      if (read_en) begin
        refill_patch <= read_patch;
        refill_entry <= first[read_patch];
        refill_next  <= read_patch + 1'b1;
      end
      for (int p = 0; p < NumPatches; p++) begin
        if (pop_valid[p]) begin
          slot_valid[p] <= kept_valid[p] >> 1;
          for (int k = 0; k < HeadSlots - 1; k++) begin
            slot_entry[p][k] <= kept_entry[p][k+1];
          end
        end else begin
          slot_valid[p] <= kept_valid[p];
          slot_entry[p] <= kept_entry[p];
        end
      end
    end
  end

  // Load the payloads alongside
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPatches; p++) begin
      if (pop_valid[p]) begin
        for (int k = 0; k < HeadSlots - 1; k++) begin
          slot_payload[p][k] <= kept_payload[p][k+1];
        end
      end else begin
        slot_payload[p] <= kept_payload[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      head[p] = '{valid: head_valid[p], entry: head_entry[p], instr: head_payload[p]};
    end
  end

endmodule
