// Ring cover points

// Header fields that the link model rewrites, each with the drop it must cause
typedef enum int unsigned {
  RewriteHops,
  RewriteKind,
  RewriteBeam,
  RewriteStream,
  RewriteAlign,
  RewriteRole,
  RewriteLate,
  RewriteEarly,
  RewriteBeamEpoch,
  RewriteStreamEpoch,
  RewriteLog2n,
  RewriteChunk
} ebc_tb_rewrite_e;

localparam int unsigned NumRewrites = 12;

class ebc_tb_ring_coverage;
  int unsigned link;
  int unsigned cause;
  int unsigned role;
  int unsigned dir;
  int unsigned log2n;
  int unsigned field;
  int unsigned node;
  bit core_domain;
  bit joint_change;
  bit ded_with_crc;
  int unsigned ram_group;
  bit ram_double;

  // Input link as 2 x sender + direction, cause as in ebc_pkg::ring_drop_e
  covergroup drop_cg;
    input_link: coverpoint link {bins link[] = {[0 : 7]};}
    drop_cause: coverpoint cause {bins cause[] = {[0 : 5]};}
    link_cause: cross input_link, drop_cause;
  endgroup

  covergroup layout_cg;
    beam_role: coverpoint role {bins role[] = {[1 : 3]};}
    beam_dir: coverpoint dir {bins dir[] = {0, 1};}
    length: coverpoint log2n {bins length[] = {[8 : 10]};}
    role_dir_length: cross beam_role, beam_dir, length;
  endgroup

  covergroup rewrite_cg;
    header_field: coverpoint field {bins field[] = {[0 : NumRewrites - 1]};}
  endgroup

  covergroup reset_cg;
    reset_node: coverpoint node {bins node[] = {[0 : 3]};}
    domain: coverpoint core_domain;
    node_domain: cross reset_node, domain;
  endgroup

  covergroup corner_cg;
    length_with_membership: coverpoint joint_change {bins hit = {1};}
    skew_ded_with_crc: coverpoint ded_with_crc {bins hit = {1};}
  endgroup

  covergroup ram_cg;
    group: coverpoint ram_group {bins group[] = {8, 9};}
    kind: coverpoint ram_double;
    group_kind: cross group, kind;
  endgroup

  function new();
    drop_cg = new();
    layout_cg = new();
    rewrite_cg = new();
    reset_cg = new();
    corner_cg = new();
    ram_cg = new();
  endfunction

  function void sample_drop(int unsigned input_link, int unsigned drop_cause);
    link = input_link;
    cause = drop_cause;
    drop_cg.sample();
  endfunction

  function void sample_layout(int unsigned beam_role, int unsigned beam_dir, int unsigned length);
    role = beam_role;
    dir = beam_dir;
    log2n = length;
    layout_cg.sample();
  endfunction

  function void sample_rewrite(ebc_tb_rewrite_e rewrite);
    field = int'(rewrite);
    rewrite_cg.sample();
  endfunction

  function void sample_reset(int unsigned reset_node, bit core);
    node = reset_node;
    core_domain = core;
    reset_cg.sample();
  endfunction

  function void sample_joint_change();
    joint_change = 1'b1;
    corner_cg.sample();
    joint_change = 1'b0;
  endfunction

  function void sample_ded_with_crc();
    ded_with_crc = 1'b1;
    corner_cg.sample();
    ded_with_crc = 1'b0;
  endfunction

  function void sample_ram(int unsigned group, bit double_bit);
    ram_group = group;
    ram_double = double_bit;
    ram_cg.sample();
  endfunction
endclass
