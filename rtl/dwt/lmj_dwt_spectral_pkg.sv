package lmj_dwt_spectral_pkg;

  // role of a band-line within its segment
  typedef enum logic [2:0] {
    RoleFirstEven = 3'd0,
    RoleFirstOdd = 3'd1,
    RoleEven = 3'd2,
    RoleOdd = 3'd3,
    RoleLast = 3'd4
  } role_e;

  // what fills an output slot
  typedef enum logic [1:0] {
    SourceOwn = 2'd0,
    SourceTail = 2'd1,
    SourceMarker = 2'd2
  } source_e;

endpackage
