package al1_cfg_pkg;

  localparam int unsigned CacheBytes = 16384;
  localparam int unsigned Ways = 4;
  localparam int unsigned Banks = 2;
  localparam int unsigned Mshrs = 16;
  localparam int unsigned Waves = 8;
  localparam int unsigned EpochW = 6;
  localparam int unsigned CmbEntries = 4;
  localparam int unsigned WcEntries = 4;
  localparam int unsigned LinkBytes = 32;

  // sizing of internal queues
  localparam int unsigned RspLines = 4;
  localparam int unsigned RetSlots = Mshrs + 16;
  localparam int unsigned RetEntries = Mshrs + 32;
  localparam int unsigned WriteTags = 32;
  localparam int unsigned OutqDepth = 16;
  localparam int unsigned ReqCredits = 8;
  localparam int unsigned WdCredits = 8;

endpackage
