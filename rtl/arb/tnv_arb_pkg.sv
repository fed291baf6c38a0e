// Keys, classes and the pick record shared by the arbiter's modules
package tnv_arb_pkg;
  import tnv_pkg::*;

  localparam int unsigned GroupSize = 32;
  localparam int unsigned LocalW = 5;
  localparam int unsigned GroupIdxW = QidW - LocalW;
  localparam int unsigned RankW = 3;
  localparam int unsigned KeyW = RankW + 2;
  localparam int unsigned ClassW = 3;
  localparam int unsigned BurstW = 4;
  localparam int unsigned LimitW = 8;
  localparam int unsigned CreditW = TagW + 2;

  // Class of an SQ for the round robin inside a function
  localparam logic [ClassW-1:0] ClassAdmin = 3'd4;
  localparam logic [ClassW-1:0] ClassPlain = 3'd0;

  // Rank inside a function, lower goes first
  localparam logic [RankW-1:0] RankAdmin = 3'd0;
  localparam logic [RankW-1:0] RankUrgent = 3'd1;
  localparam logic [RankW-1:0] RankPlain = 3'd2;
  localparam logic [RankW-1:0] RankCredited = 3'd1;
  localparam logic [RankW-1:0] RankSpent = 3'd4;

  localparam logic [1:0] PrioUrgent = 2'd0;

  function automatic logic [RankW-1:0] rank_of(input logic admin, input logic wrr,
                                               input logic [1:0] prio, input logic credited);
    if (admin) return RankAdmin;
    else if (!wrr) return RankPlain;
    else if (prio == PrioUrgent) return RankUrgent;
    else if (credited) return RankCredited + RankW'(prio);
    else return RankSpent + RankW'(prio);
  endfunction

  // The SQ picked, with what the issue needs of its function worked out beside
  // the tree: fetch allowed, a spent class that must wait, and the burst cap
  typedef struct packed {
    logic [GroupIdxW-1:0] group;
    logic [LocalW-1:0] local_index;
    logic [FnW-1:0] fn;
    logic marked;
    logic [ClassW-1:0] class_id;
    logic allowed;
    logic wait_round;
    logic [BurstW-1:0] burst;
  } tnv_arb_pick_t;

endpackage
