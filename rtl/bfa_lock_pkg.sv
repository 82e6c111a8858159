// Types passed between the lock engine, its walkers, the waiter pool and the deadline scheduler.
package bfa_lock_pkg;
  import bfa_pkg::*;

  localparam int unsigned LevelWidth = 2;

  // QUEUE NODE
  // A reader's run field names the first node of its run, so a run number is never reused
  // while the run is queued.
  typedef struct packed {
    logic                   linked;
    logic [LockIdWidth-1:0] lock;
    logic [LevelWidth-1:0]  level;
    logic                   reader;
    logic [NodeIdWidth-1:0] run;
    logic                   prev_valid;
    logic [NodeIdWidth-1:0] prev;
    logic                   next_valid;
    logic [NodeIdWidth-1:0] next;
    logic [LevelWidth-1:0]  next_level;
    logic                   next_reader;
    logic                   next_same_run;
  } bfa_waiter_node_t;

  // S1 insertion, also the lookup key of the waiter pool
  typedef struct packed {
    logic [NodeIdWidth-1:0] node;
    logic [LockIdWidth-1:0] lock;
    logic [LevelWidth-1:0]  level;
    logic                   reader;
    bfa_lock_mode_e         mode;
  } bfa_queue_insert_t;

  // Stretch of one queue taken out by a grant (a writer, or a whole reader run)
  typedef struct packed {
    logic                   valid;
    logic [LockIdWidth-1:0] lock;
    logic                   prior_valid;
    logic [NodeIdWidth-1:0] prior;
    logic                   following_valid;
    logic [NodeIdWidth-1:0] following;
    logic [LevelWidth-1:0]  following_level;
    logic                   following_reader;
  } bfa_queue_cut_t;

  // Hand-off position: the node visited this cycle with a copy of its state, and where the
  // walk resumes after visiting a node that S1 linked ahead of it. The copy is taken one cycle
  // early, so a visit decides from flops. The copy leaves out the insertion that S1 makes in the
  // cycle it is taken.
  typedef struct packed {
    logic                   valid;
    logic [LockIdWidth-1:0] lock;
    logic [NodeIdWidth-1:0] node;
    bfa_waiter_node_t       state;
    logic                   expired;
    logic                   readers;       // readers hold the lock
    logic                   resume_valid;
    logic [NodeIdWidth-1:0] resume;
    logic [LevelWidth-1:0]  resume_level;
    logic                   semaphore;     // a walk that grants nothing posts a unit
    logic                   move;          // SIGNAL or BROADCAST on a condition variable
    logic                   broadcast;
    logic [NodeIdWidth-1:0] last;          // tail at the BROADCAST's S1
    logic [LockIdWidth-1:0] mutex;         // where a moved node goes
  } bfa_walk_t;

  // How the insertion left out of a walk copy changes the visit, if S1 made it
  typedef struct packed {
    logic first;   // the new node is visited first
    logic behind;  // the new node follows the visited one
    logic ahead;   // the new node precedes the visited one
  } bfa_walk_insert_t;

  // Revocation of a peer node's hold during a home clean-up, a RELEASE of lock by node
  typedef struct packed {
    logic [LockIdWidth-1:0] lock;
    logic [NodeIdWidth-1:0] node;
  } bfa_revoke_t;

  // COMMAND KINDS
  function automatic logic is_acquire(input bfa_sync_kind_e kind);
    return kind == SyncAcquire || kind == SyncAcquireShared;
  endfunction

  function automatic logic is_signal(input bfa_sync_kind_e kind);
    return kind == SyncSignal || kind == SyncBroadcast;
  endfunction

  // Commands that may start a walk in S1
  function automatic logic is_walk_start(input bfa_sync_kind_e kind);
    return kind == SyncRelease || kind == SyncWait || is_signal(kind);
  endfunction

  // NODE SETS
  // The width of a node set follows the node count of the build, so these functions sit in a
  // class parameterized by that count.
  virtual class bfa_node_sets #(
      parameter int unsigned NumNodes = 2 ** NodeIdWidth
  );
    static function automatic logic [NumNodes-1:0] decode(input logic [NodeIdWidth-1:0] index);
      logic [NumNodes-1:0] set;
      for (int unsigned n = 0; n < NumNodes; n++) set[n] = index == NodeIdWidth'(n);
      return set;
    endfunction

    static function automatic bfa_waiter_node_t pick(input bfa_waiter_node_t [NumNodes-1:0] nodes,
                                                     input logic [NumNodes-1:0] set);
      bfa_waiter_node_t node = '0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (set[n]) node |= nodes[n];
      end
      return node;
    endfunction
  endclass

endpackage
