// Commit engine as software sees it

class ebc_ref_arm;
  longint unsigned count;
  bit [3:0] streams;
  bit [9:0] beams;
  bit draining;
endclass

class ebc_ref_commit;
  // Reason codes of ARM_RESULT
  localparam int unsigned ReasonOk = 0;
  localparam int unsigned ReasonUnlocked = 1;
  localparam int unsigned ReasonTargets = 2;
  localparam int unsigned ReasonPast = 3;
  localparam int unsigned ReasonBusy = 4;
  localparam int unsigned ReasonDuplicate = 5;
  localparam int unsigned ReasonBeamAlign = 6;
  localparam int unsigned ReasonStreamAlign = 7;
  localparam int unsigned ReasonNoArm = 8;
  localparam int unsigned ReasonTooLate = 9;
  localparam int unsigned ReasonRelock = 10;

  localparam longint unsigned Guard = 1024;
  localparam longint unsigned CancelMargin = 256;

  int unsigned num_streams;
  int unsigned max_log2n;
  bit beam_enable;

  // Register banks of every stream, and which one is active
  ebc_pkg::stream_cfg_t bank[4][2];
  bit active[4];
  bit beam_active[ebc_pkg::NumBeams];
  ebc_ref_arm arms[$];

  function new(int unsigned num_streams, int unsigned max_log2n, bit beam_enable);
    this.num_streams = num_streams;
    this.max_log2n   = max_log2n;
    this.beam_enable = beam_enable;
    reset();
  endfunction

  // State after a core reset
  function void reset();
    for (int s = 0; s < 4; s++) begin
      for (int b = 0; b < 2; b++) bank[s][b] = reset_cfg();
      active[s] = 1'b0;
    end
    foreach (beam_active[b]) beam_active[b] = 1'b0;
    arms.delete();
  endfunction

  function ebc_pkg::stream_cfg_t reset_cfg();
    ebc_pkg::stream_cfg_t value;
    value = '0;
    value.log2n = ebc_pkg::log2n_t'(max_log2n);
    value.fft_scale = 13'h1FFF;
    return value;
  endfunction

  function ebc_pkg::stream_cfg_t active_cfg(int unsigned stream);
    return bank[stream][active[stream]];
  endfunction

  function ebc_pkg::stream_cfg_t shadow_cfg(int unsigned stream);
    return bank[stream][!active[stream]];
  endfunction

  function bit running(int unsigned stream);
    return bank[stream][active[stream]].enable;
  endfunction

  // A target with an arm pending or draining is locked
  function bit stream_locked(int unsigned stream);
    foreach (arms[i]) if (arms[i].streams[stream]) return 1'b1;
    return 1'b0;
  endfunction

  function bit beam_locked(int unsigned beam);
    foreach (arms[i]) if (arms[i].beams[beam]) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_draining();
    foreach (arms[i]) if (arms[i].draining) return 1'b1;
    return 1'b0;
  endfunction

  // Bank and table writes that the node must refuse
  function bit shadow_write_refused(int unsigned stream);
    return stream_locked(stream);
  endfunction

  function bit static_table_refused(int unsigned stream);
    return running(stream) || stream_locked(stream);
  endfunction

  function bit gain_table_refused(int unsigned stream, bit table_bank);
    if ((running(stream) || stream_locked(stream)) && active_cfg(stream).gain_bank == table_bank)
      return 1'b1;
    return stream_locked(stream) && shadow_cfg(stream).gain_bank == table_bank;
  endfunction

  function void write_shadow(int unsigned stream, ebc_pkg::stream_cfg_t value);
    bank[stream][!active[stream]] = value;
  endfunction

  // Reason of an arm checked with time base now, lowest code first
  function int unsigned check(bit [3:0] streams, bit [9:0] beams, longint unsigned at,
                              longint unsigned now, bit time_locked);
    if (!time_locked) return ReasonUnlocked;
    if (streams == 0 && beams == 0) return ReasonTargets;
    for (int s = num_streams; s < 4; s++) if (streams[s]) return ReasonTargets;
    if (!beam_enable && beams != 0) return ReasonTargets;
    if (at <= now + Guard) return ReasonPast;
    for (int s = 0; s < 4; s++) if (streams[s] && stream_locked(s)) return ReasonBusy;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) if (beams[b] && beam_locked(b)) return ReasonBusy;
    foreach (arms[i]) if (!arms[i].draining && arms[i].count == at) return ReasonDuplicate;
    if (beams != 0 && at % 8192 != 0) return ReasonBeamAlign;
    if (at % ebc_pkg::ChunkSamples != 0) return ReasonStreamAlign;
    for (int s = 0; s < 4; s++) begin
      if (!streams[s]) continue;
      if (at % (64'd1 << active_cfg(s).log2n) != 0) return ReasonStreamAlign;
      if (at % (64'd1 << shadow_cfg(s).log2n) != 0) return ReasonStreamAlign;
    end
    return ReasonOk;
  endfunction

  // Take an arm that the check accepted
  function ebc_ref_arm accept(bit [3:0] streams, bit [9:0] beams, longint unsigned at);
    ebc_ref_arm arm;
    arm = new();
    arm.count = at;
    arm.streams = streams;
    arm.beams = beams;
    arm.draining = 1'b0;
    arms.push_back(arm);
    return arm;
  endfunction

  function int unsigned check_cancel(longint unsigned at, longint unsigned now);
    bit found;
    found = 1'b0;
    foreach (arms[i]) if (arms[i].count == at) found = 1'b1;
    if (!found) return ReasonNoArm;
    if (at <= now + CancelMargin) return ReasonTooLate;
    return ReasonOk;
  endfunction

  function ebc_ref_arm take_cancel(longint unsigned at);
    foreach (arms[i]) begin
      if (arms[i].count == at) begin
        ebc_ref_arm arm;
        arm = arms[i];
        arms.delete(i);
        return arm;
      end
    end
    return null;
  endfunction

  // A relock is refused while a stream runs, while an arm changes an enable, and while an arm
  // has C at or before T + 256, which covers every draining arm
  function bit relock_refused(longint unsigned now);
    for (int s = 0; s < num_streams; s++) if (running(s)) return 1'b1;
    foreach (arms[i]) begin
      if (arms[i].draining || arms[i].count <= now + CancelMargin) return 1'b1;
      for (int s = 0; s < 4; s++)
      if (arms[i].streams[s] && shadow_cfg(s).enable != active_cfg(s).enable) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pending arms that an accepted relock cancels
  function int unsigned relock();
    int unsigned cancelled;
    cancelled = arms.size();
    arms.delete();
    return cancelled;
  endfunction

  function longint unsigned release_count(ebc_ref_arm arm);
    return arm.count + (64'd8 << max_log2n);
  endfunction

  // Release an arm: the shadow becomes active and the old bank a copy without model_load
  function void release_arm(ebc_ref_arm arm);
    for (int s = 0; s < 4; s++) begin
      if (!arm.streams[s]) continue;
      active[s] = !active[s];
      bank[s][!active[s]] = bank[s][active[s]];
      bank[s][!active[s]].model_load = 1'b0;
    end
    for (int b = 0; b < ebc_pkg::NumBeams; b++) if (arm.beams[b]) beam_active[b] = !beam_active[b];
    foreach (arms[i]) begin
      if (arms[i] == arm) begin
        arms.delete(i);
        break;
      end
    end
  endfunction

  // Mark arms whose count the time base has certainly reached
  function void advance(longint unsigned now);
    foreach (arms[i]) if (now >= arms[i].count) arms[i].draining = 1'b1;
  endfunction
endclass
