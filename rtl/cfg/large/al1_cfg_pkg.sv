package al1_cfg_pkg;

  localparam int unsigned CacheBytes = 65536;
  localparam int unsigned Ways = 8;
  localparam int unsigned Banks = 4;
  localparam int unsigned Mshrs = 64;
  localparam int unsigned Waves = 32;
  localparam int unsigned EpochW = 12;
  localparam int unsigned CmbEntries = 16;
  localparam int unsigned WcEntries = 8;
  localparam int unsigned LinkBytes = 64;

  // sizing of internal queues
  localparam int unsigned RspLines = 6;
  localparam int unsigned RetSlots = Mshrs + 16;
  localparam int unsigned RetEntries = Mshrs + 32;
  localparam int unsigned WriteTags = 64;
  localparam int unsigned OutqDepth = 16;
  localparam int unsigned ReqCredits = 8;
  localparam int unsigned WdCredits = 8;

endpackage
