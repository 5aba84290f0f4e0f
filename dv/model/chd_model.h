#ifndef CHD_MODEL_H
#define CHD_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../harness/shader_fn.h"
#include "fp_ref.h"

namespace chd {
namespace model {

// build parameters and the sizes derived from them

struct Build {
  int tile_size = 32;
  int pass_prims = 2048;
  int samples = 4;
  int quads_per_clock = 2;

  int tile_shift() const { return tile_size == 16 ? 4 : 5; }
  int tiles_per_axis() const { return 2048 / tile_size; }
  int blocks_x() const { return tiles_per_axis() / 4; }
  int blocks() const { return tiles_per_axis() * tiles_per_axis() / 8; }
  int groups() const { return pass_prims / 64; }
  uint32_t state_offset() const { return uint32_t(pass_prims) * 64; }
  uint32_t fine_offset() const { return state_offset() + 256 * 32; }
  uint32_t region_bytes() const { return fine_offset() + uint32_t(groups() * blocks()) * 64; }
  uint32_t build_register() const;
};

// register values the model needs

struct Registers {
  uint32_t ring_base = 0;
  uint32_t ring_size = 0;
  uint32_t pass_base[2] = {0, 0};
  uint32_t bin_win_base = 0;
  uint32_t bin_win_limit = 0;
  uint32_t rt_win_base = 0;
  uint32_t rt_win_limit = 0;
  uint32_t context = 0;
};

using Bits256 = std::array<uint64_t, 4>;

void set_bits(Bits256& v, int lsb, int width, uint64_t value);
uint64_t get_bits(const Bits256& v, int lsb, int width);

// one beat of the vertex stream

struct Beat {
  uint32_t x = 0;
  uint32_t y = 0;
  uint32_t z = 0;
  uint32_t w = 0;
  bool restart = false;
  bool last = false;
};

// the 22 state words

enum StateWord {
  kRaster = 0,
  kDepth = 1,
  kStencil = 2,
  kStencilOps = 3,
  kBlend = 4,
  kBlendConstRg = 5,
  kBlendConstBa = 6,
  kPointSize = 7,
  kVpScaleX = 8,
  kVpOffsetX = 9,
  kVpScaleY = 10,
  kVpOffsetY = 11,
  kRtSize = 12,
  kRtFormat = 13,
  kRtColorBase = 14,
  kRtColorPitch = 15,
  kRtDepthBase = 16,
  kScratchColorBase = 17,
  kScratchDepthBase = 18,
  kClearColorRg = 19,
  kClearColorBa = 20,
  kClearDepth = 21,
  kStateWords = 22
};

using StateVector = std::array<uint32_t, kStateWords>;

// render-target state latched for a frame (words 12 to 21)

struct RtState {
  std::array<uint32_t, 10> words{};  // word 12 + i

  int width() const { return int(words[0] & 0x7FF) + 1; }
  int height() const { return int((words[0] >> 16) & 0x7FF) + 1; }
  int format() const { return int(words[1] & 3); }
  bool depth_store() const { return (words[1] >> 2) & 1; }
  uint32_t color_base() const { return words[2]; }
  uint32_t color_pitch() const { return words[3]; }
  uint32_t depth_base() const { return words[4]; }
  uint32_t scratch_color_base() const { return words[5]; }
  uint32_t scratch_depth_base() const { return words[6]; }
  uint32_t clear_color_rg() const { return words[7]; }
  uint32_t clear_color_ba() const { return words[8]; }
  uint32_t clear_depth() const { return words[9]; }
  int pixel_bytes() const { return format() == 0 ? 4 : (format() == 1 ? 2 : 8); }
  // sample surface pitch in bytes for a sample of the given size
  uint32_t sample_pitch(const Build& b, int bytes) const {
    return uint32_t((width() + 15) / 16 * 16) * uint32_t(b.samples) * uint32_t(bytes);
  }
};

// screen-space triangle as it enters setup

struct ScreenVertex {
  int32_t x = 0;  // 1/256 pixel, 21-bit range
  int32_t y = 0;
  uint32_t z = 0;  // unorm24
};

// setup record of one primitive, decoded and packed

struct PrimRecord {
  ScreenVertex v[3];
  int64_t area2 = 0;
  uint32_t z0 = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  uint32_t rarea = 0;
  int state_index = 0;
  bool no_cull = false;  // from a point or line
  // source record
  uint32_t prim_in_draw = 0;
  uint32_t draw_in_frame = 0;
  uint32_t corner_w[3] = {0, 0, 0};
  uint32_t weight1[3] = {0, 0, 0};
  uint32_t weight2[3] = {0, 0, 0};
  // draw state the back end uses (state record bits [191:0])
  Bits256 state{};

  Bits256 beat0() const;
  Bits256 beat1() const;
};

// fault record as logged by cmd

struct Fault {
  uint8_t code = 0;
  uint8_t pass = 0;
  uint16_t prim = 0xFFFF;
  uint32_t addr = 0;
  uint32_t context = 0;
  // ring offset of the packet being decoded when the fault was raised
  uint32_t packet_offset = 0;
  // other addresses that the specification also allows for this fault
  std::vector<uint32_t> alt_addr;
};

struct Counters {
  uint32_t prims = 0;
  uint32_t nan = 0;
  uint32_t culled = 0;
  uint32_t clipped = 0;
  uint32_t zero_area = 0;
  uint32_t face = 0;
  uint32_t off_target = 0;
  uint32_t passes = 0;
};

// one bin pass as the front end hands it over

struct Pass {
  int index = 0;    // in the model's list, from 0
  int number = 0;   // pass number, modulo 256
  int buffer = 0;   // 0 or 1
  int frame = 0;    // frame index in the model's list
  bool first = false;
  bool last = false;
  bool flushed = false;  // ended; an open pass at the end of input is not
  uint32_t base = 0;
  RtState rt;
  std::vector<PrimRecord> prims;      // index = primitive ID
  std::vector<Bits256> state_records;  // index = state index
  // fine words: tile (tx, ty), group g at [(ty * tiles_per_axis + tx) * groups + g]
  std::vector<uint64_t> fine;

  uint64_t fine_word(const Build& b, int tx, int ty, int g) const;
  uint32_t coarse_word(const Build& b, int tx, int ty) const;
  // coarse row of block b as the front end's read port returns it, GROUPS bits per tile
  std::vector<uint64_t> coarse_row(const Build& b, int block) const;  // 64-bit chunks, LSB first
  std::vector<int> tile_ids(const Build& b, int tx, int ty) const;
  uint32_t record_address(int id) const { return base + 64u * uint32_t(id); }
  uint32_t state_address(const Build& b, int i) const { return base + b.state_offset() + 32u * uint32_t(i); }
  uint32_t fine_address(const Build& b, int g, int block) const {
    return base + b.fine_offset() + 64u * uint32_t(g * b.blocks() + block);
  }
  // every byte the front end must write for this pass: records, state records
  // and the nonzero fine words
  void for_each_write(const Build& b, const std::function<void(uint32_t, uint8_t)>& fn) const;
};

// clipper vertex: flushed position and the weights of source vertices 1 and 2

struct ClipVertex {
  uint32_t x = 0;
  uint32_t y = 0;
  uint32_t z = 0;
  uint32_t w = 0;
  uint32_t b1 = 0;
  uint32_t b2 = 0;
};

// a corner of the clipped polygon after the divide and viewport
struct ClipCorner {
  ScreenVertex screen;
  uint32_t w = 0;
  uint32_t weight1 = 0;  // 20 fraction bits
  uint32_t weight2 = 0;
};

struct Viewport {
  uint32_t scale_x = 0;
  uint32_t offset_x = 0;
  uint32_t scale_y = 0;
  uint32_t offset_y = 0;
};

enum class ClipOutcome { kKept, kEmpty, kDropped };

// planes that cut (bit per plane: w, near, far, x low, x high, y low, y high)
// and the largest polygon, for tests that must reach a case
struct ClipTrace {
  uint32_t planes_cut = 0;
  int max_vertices = 0;
};

// guard band of the clipper planes in pixels, FP32; segments are clipped
// closer in so that their expansion stays inside the band
const uint32_t kGuardBand = 0x45800000u;         // 4096.0
const uint32_t kGuardBandSegment = 0x457C0000u;  // 4032.0

inline uint32_t flush_denormal(uint32_t a) { return ((a >> 23) & 0xFF) == 0 ? (a & 0x80000000u) : a; }

// Sutherland-Hodgman over the seven planes; a triangle's polygon or a
// segment's two ends, replaced by the result
ClipOutcome clip_polygon(std::vector<ClipVertex>* polygon, bool segment, const Viewport& vp, uint32_t band,
                         ClipTrace* trace = nullptr);

// divide, viewport and fixed point of an output corner; false drops the primitive
bool clip_corner(const ClipVertex& v, const Viewport& vp, ClipCorner* corner);

// what the clipper did over a run, out of every primitive assembled
struct ClipStats {
  uint64_t assembled = 0;
  uint64_t kept = 0;
  uint64_t empty = 0;
  uint64_t dropped = 0;
  uint64_t fan_triangles = 0;
  uint64_t segments = 0;
  uint32_t planes_cut = 0;
  int max_vertices = 0;
};

// shader request seen by the model

struct Request {
  int pass_index = 0;  // index into passes
  uint32_t pass = 0;   // pass number
  uint32_t prim = 0;
  uint32_t x = 0;
  uint32_t y = 0;
  uint16_t coverage = 0;
  uint32_t bary[8] = {0};
  bool late = false;  // draw has shader discard or shader depth
  // an earlier late quad at this position in this tile and pass may still be
  // in flight, so the block may also send this quad untested (coverage
  // between tested and raster coverage)
  bool may_be_untested = false;
  uint16_t raster_coverage = 0;
};

// a surface written by the back end; bytes of pixels outside the render
// target are not part of it

struct Surface {
  bool valid = false;
  uint32_t base = 0;
  uint32_t pitch = 0;      // bytes between rows in memory
  uint32_t row_bytes = 0;  // bytes written per row
  int rows = 0;
  std::vector<uint8_t> data;  // rows * row_bytes

  void init(uint32_t b, uint32_t p, uint32_t rb, int r) {
    valid = true;
    base = b;
    pitch = p;
    row_bytes = rb;
    rows = r;
    data.assign(size_t(rb) * size_t(r), 0);
  }
  uint8_t* at(int row, uint32_t offset) { return &data[size_t(row) * row_bytes + offset]; }
  const uint8_t* at(int row, uint32_t offset) const { return &data[size_t(row) * row_bytes + offset]; }
  void for_each_byte(const std::function<void(uint32_t, uint8_t)>& fn) const;
};

// results of one frame at the back end

struct Frame {
  int index = 0;
  bool ended = false;  // END_FRAME seen
  std::vector<int> passes;  // indexes into the pass list
  RtState rt;
  Surface color;          // resolved render target
  Surface depth;          // depth store surface, when enabled
  Surface scratch_color;  // last scratch store of the frame, when it has one
  Surface scratch_depth;
  std::vector<Request> requests;
  // tile buffers after the frame's last pass, sample (x, y, s) at
  // (y * width + x) * samples + s; color as stored in the target format
  std::vector<uint64_t> color_samples;
  std::vector<uint32_t> depth_samples;
};

using Shader = std::function<ShaderOutput(const ShaderInput&)>;

// the reference model of the whole block

class Model {
 public:
  explicit Model(const Build& build);

  void set_registers(const Registers& regs) { regs_ = regs; }
  void set_shader(Shader shader) { shader_ = std::move(shader); }
  // large frames can skip the request list, which costs about 100 bytes a quad
  void set_keep_requests(bool keep) { keep_requests_ = keep; }
  const Build& build() const { return build_; }

  // Decode packets in ring order. dwords are the ring contents from
  // ring_offset on, up to RING_TAIL, and beats are the stream beats of the
  // draws among them (more beats may follow in later calls). Calls continue
  // where the previous one stopped. Returns false when a fault stopped it.
  bool run(const std::vector<uint32_t>& dwords, uint32_t ring_offset, const std::vector<Beat>& beats);

  // render every frame that has ended and is not yet rendered
  void render();

  // software clears the fault: state words return to their reset values,
  // open work is dropped, and the next draw or END_FRAME opens a new frame
  // whose first pass takes number 0 in buffer 0
  void clear_fault();

  // number and buffer of the next pass, for a model that takes over from a
  // block that has already run passes without a fault
  void set_next_pass(int number, int buffer);

  const std::vector<Pass>& passes() const { return passes_; }
  const std::vector<Frame>& frames() const { return frames_; }
  const Counters& counters() const { return counters_; }
  const std::vector<Fault>& faults() const { return faults_; }
  bool faulted() const { return faulted_; }
  const StateVector& state() const { return state_; }
  uint32_t frame_count() const { return frames_done_; }
  const ClipStats& clip_stats() const { return clip_stats_; }
  Viewport viewport() const {
    return Viewport{state_[kVpScaleX], state_[kVpOffsetX], state_[kVpScaleY], state_[kVpOffsetY]};
  }

  // pieces the tests also use directly

  // per-vertex arithmetic of the specification
  struct VertexResult {
    bool bad = false;
    uint32_t outcode = 0;  // bit 0 left, 1 right, 2 bottom, 3 top, 4 near, 5 far, 6 w-plane
    bool outside_guard = false;
    ScreenVertex screen;
  };
  VertexResult transform(const Beat& v) const;

  // setup of one screen triangle against the current state; fills rec and
  // returns 0 (accepted), 1 (zero area), 2 (face culled) or 3 (off target)
  int setup(const ScreenVertex v[3], bool no_cull, const RtState& rt, PrimRecord* rec) const;

  // tiles marked for a record in a render target
  std::vector<std::pair<int, int>> bin_tiles(const PrimRecord& rec, const RtState& rt) const;

 private:
  void fault(uint8_t code, uint32_t addr, uint16_t prim = 0xFFFF);
  bool state_word_ok(int index, uint32_t value) const;
  void latch_frame();
  void open_pass();
  void end_pass(bool last);
  void emit_triangle(const ScreenVertex v[3], bool no_cull, const uint32_t w[3],
                     const uint32_t weight1[3], const uint32_t weight2[3]);
  void assemble_draw(int topology, const std::vector<Beat>& beats);
  void primitive(int topology, const std::vector<const Beat*>& verts);
  void clip_triangle(const std::vector<const Beat*>& verts);
  void clip_segment(const std::vector<const Beat*>& verts);
  // point (a == b) or line from a to b, expanded to two triangles
  void expand(const ClipCorner& a, const ClipCorner& b, bool point);
  uint32_t ring_address(uint32_t dword_index) const;

  void render_frame(Frame& frame);

  Build build_;
  Registers regs_;
  Shader shader_;
  bool keep_requests_ = true;
  StateVector state_{};
  bool state_dirty_ = true;

  // front-end progress
  std::vector<uint32_t> pending_dwords_;
  uint32_t pending_offset_ = 0;
  uint32_t packet_offset_ = 0;
  std::vector<Beat> pending_beats_;
  size_t beat_pos_ = 0;
  bool faulted_ = false;
  bool frame_open_ = false;
  bool pass_open_ = false;
  bool pass_started_ = false;  // a pass number is taken and not yet ended
  int next_buffer_ = 0;
  uint32_t pass_number_ = 0;
  uint32_t draw_in_frame_ = 0;
  uint32_t prim_in_draw_ = 0;
  RtState frame_rt_;
  int current_frame_ = -1;
  int rendered_frames_ = 0;
  bool window_fault_ = false;
  uint32_t frames_done_ = 0;

  std::vector<Pass> passes_;
  std::vector<Frame> frames_;
  Counters counters_;
  std::vector<Fault> faults_;
  ClipStats clip_stats_;
};

// rasterization pieces shared by the model and the invariant checks

struct Edge {
  int64_t a = 0;  // coefficient of x (normalized, positive inside)
  int64_t b = 0;  // coefficient of y
  int64_t c = 0;  // N(P) = a * Px + b * Py + c
  bool top_left = false;
  int64_t at(int64_t px, int64_t py) const { return a * px + b * py + c; }
  bool inside(int64_t px, int64_t py) const {
    int64_t n = at(px, py);
    return n > 0 || (n == 0 && top_left);
  }
};

// edges (0,1), (1,2), (2,0) of a triangle with nonzero area
void triangle_edges(const ScreenVertex v[3], Edge edges[3]);

// sample offsets in 1/256 pixel from the pixel's top-left corner
void sample_offset(int samples, int s, int* dx, int* dy);

// coverage of sample s of pixel (px, py), ignoring the render target
bool covers(const Edge edges[3], int samples, int px, int py, int s);

// invariant checks; each returns an empty string when it holds

// every tile holding a covered sample of a primitive has the primitive's bit
std::string check_conservative(const Model& model, const Pass& pass);

// primitive IDs seen by one tile are strictly ascending
std::string check_ascending(const std::vector<int>& ids);

// two triangles sharing the edge (p, q): no sample covered by both, and no
// sample on the shared segment that lies inside the union and is covered by
// neither; samples within the pixel box given are tested
std::string check_watertight(const ScreenVertex a[3], const ScreenVertex b[3], int samples, int x0, int y0,
                             int x1, int y1);

}  // namespace model
}  // namespace chd

#endif
