package tb_ring_fetch_pkg;

  import gfbc_reproject_pkg::*;

  typedef enum int unsigned {
    MapSmooth,
    MapWrap,
    MapBackward,
    MapSteep,
    MapReach,
    MapVoid
  } map_kind_e;

  // Horizontal steps and tilts are in 1/2048 pixel per pixel, so a step of 64 is 1/32 pixel
  // per pixel, the unit of the source positions.
  typedef struct {
    map_kind_e kind;
    int        stress_rows;
    longint    center_x;
    longint    center_y;
    longint    vertical_scale;
    longint    stress_step;
    longint    stress_wrap;
    longint    hstep[Channels];
    longint    shift_u[Channels];
    longint    shift_v[Channels];
    longint    tilt[Channels];
    longint    zigzag[Channels];
  } mapping_t;

  typedef struct {
    longint     su;
    longint     sv;
    lane_kind_e kind;
    int         col;
    int         col_next;
    int         row;
    int         row_next;
  } lane_ref_t;

  localparam longint StepLow = 0;
  localparam longint StepHigh = 48;
  localparam longint RiseLow = -2;
  localparam longint RiseHigh = 2;

  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // triangle of period 64 pixels, which turns at every cell boundary
  function automatic longint triangle(longint x);
    longint phase;
    phase = x % 64;
    return phase < 32 ? phase : 64 - phase;
  endfunction

  // input pixel of ring count (active line since reset) and column
  function automatic channel_t source_value(longint count, longint column, int channel,
                                            int unsigned salt);
    logic [31:0] hash;
    hash = 32'(count) * 32'h9e37_79b1 ^ 32'(column) * 32'h85eb_ca77 ^
        32'(channel) * 32'hc2b2_ae3d ^ salt;
    hash ^= hash >> 15;
    hash *= 32'h2c1b_3c6d;
    hash ^= hash >> 12;
    hash *= 32'h297a_2d39;
    hash ^= hash >> 15;
    return hash[7:0];
  endfunction

  function automatic map_kind_e row_kind(mapping_t map, int y);
    return y < map.stress_rows ? map.kind : MapSmooth;
  endfunction

  function automatic bit lane_void(mapping_t map, int y, longint x);
    return row_kind(map, y) == MapVoid && ((x >> 5) + (y >> 5)) % 3 == 1;
  endfunction

  function automatic void position(mapping_t map, int reach, int y, longint x, int channel,
                                   output longint su, output longint sv);
    longint hstep;
    longint zigzag;
    longint shift_v;
    hstep   = map.hstep[channel];
    zigzag  = map.zigzag[channel];
    shift_v = map.shift_v[channel];
    case (row_kind(
        map, y
    ))
      MapBackward: hstep = -2048 - 256 * channel;
      MapSteep: zigzag = channel == 1 ? -24 : 24;
      MapReach: shift_v += 32 * (reach + 3) * (channel == 1 ? -1 : 1);
      default: ;
    endcase
    su = 32 * map.center_x + floor_shift((x - map.center_x) * hstep, 6) + map.shift_u[channel];
    // a large scale wraps around inside the frame, so the whole line stays busy
    if (row_kind(map, y) == MapWrap)
      su = (floor_shift(x * map.stress_step, 6) + 32 * channel + 3) % map.stress_wrap;
    sv = 32 * map.center_y + floor_shift((y - map.center_y) * 32 * map.vertical_scale, 10) +
        shift_v + floor_shift(x * map.tilt[channel], 6) + zigzag * triangle(x);
  endfunction

  // classification, clamped taps and window taps of one lane
  function automatic lane_ref_t classify(mapping_t map, int reach, int width, int height, int y,
                                         longint x, int channel);
    lane_ref_t lane;
    longint column;
    longint row;
    position(map, reach, y, x, channel, lane.su, lane.sv);
    column = floor_shift(lane.su, 5);
    row = floor_shift(lane.sv, 5);
    if (lane_void(map, y, x)) lane.kind = LaneVoid;
    else if (x >= width) lane.kind = LaneFill;
    else if (lane.su < 0 || lane.su >= 32 * width || lane.sv < 0 || lane.sv >= 32 * height)
      lane.kind = LaneFill;
    else if (row < y - reach || row > y + reach) lane.kind = LaneRange;
    else lane.kind = LaneBlend;
    lane.col = int'(clamp(column, 0, width - 1));
    lane.col_next = int'(min2(lane.col + 1, width - 1));
    lane.row = int'(clamp(row, max2(0, y - reach), min2(height - 1, y + reach)));
    lane.row_next = int'(min2(lane.row + 1, height - 1));
    return lane;
  endfunction

  // the geometry limits over a whole frame
  function automatic bit within_limits(mapping_t map, int reach, int width, int height,
                                       int columns);
    longint su;
    longint sv;
    longint su_next;
    longint sv_next;
    for (int y = 0; y < height; y++) begin
      for (int channel = 0; channel < Channels; channel++) begin
        position(map, reach, y, 0, channel, su, sv);
        for (int x = 0; x < columns; x++) begin
          if (lane_void(map, y, x)) return 0;
          if (x < width && su >= 0 && su < 32 * width && sv >= 0 && sv < 32 * height &&
              (floor_shift(
                  sv, 5
              ) < y - reach || floor_shift(
                  sv, 5
              ) > y + reach))
            return 0;
          if (x + 1 < columns) begin
            position(map, reach, y, x + 1, channel, su_next, sv_next);
            if (su_next - su < StepLow || su_next - su > StepHigh) return 0;
            if (sv_next - sv < RiseLow || sv_next - sv > RiseHigh) return 0;
            su = su_next;
            sv = sv_next;
          end
        end
      end
    end
    return 1;
  endfunction

endpackage
