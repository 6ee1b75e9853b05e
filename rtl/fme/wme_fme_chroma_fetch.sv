// Chroma fetch of each search loaded into one of fme's two held buffers. The cycle
// after the load works out each partition's region, one before its lower chroma base
// to two after its upper one, clamped into the block's chroma window area. Then 21
// four-row reads of the chroma copy fill the buffer's regions. A search with weight
// zero reads nothing and is ready at once.
module wme_fme_chroma_fetch #(
    parameter wme_pkg::wme_cfg_t Cfg = wme_pkg::WmeDefaultCfg,
    parameter type read_req_t = wme_pkg::chroma_read_t,
    parameter type read_rsp_t = wme_pkg::chroma_region_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                               load_valid_i,
    input logic                               load_buffer_i,
    input wme_fme_chroma_pkg::chroma_search_t load_i,

    output logic      read_valid_o,
    output read_req_t read_o,
    input  read_rsp_t read_data_i,

    output wme_fme_chroma_pkg::chroma_held_t [1:0] held_o,
    output wme_fme_chroma_pkg::region_t      [1:0] region_o,
    output logic                             [1:0] ready_o,
    output logic                                   busy_o
);

  import wme_pkg::*;
  import wme_fme_chroma_pkg::*;

  localparam int unsigned ColSelWidth = 4;
  localparam int unsigned RowSelWidth = 2;

  // Region geometry of one partition
  typedef struct packed {
    logic [6:0] col;
    logic [ChromaRegionCols-1:0][ColSelWidth-1:0] col_sel;
    coord_t first_row;
    coord_t area_top;
    coord_t area_bottom;
  } part_geometry_t;

  // Tag of one read, carried through the port latency
  typedef struct packed {
    logic buffer;
    logic [1:0] level;
    logic [3:0] row;
    logic col_group;
    logic wide;
    logic [ChromaRegionCols-1:0][ColSelWidth-1:0] col_sel;
    logic [ChromaRegionRows-1:0][RowSelWidth-1:0] row_sel;
    logic last;
  } read_tag_t;

  chroma_held_t [1:0] held_q;
  logic [1:0] ready_q;
  region_t [1:0] region_q;

  logic geometry_valid_q;
  logic geometry_buffer_q;
  // The fields of the loaded search that the geometry and the reads need
  typedef struct packed {
    window_id_t window;
    logic chained;
    seq_t seq_left;
    block_coord_t bx;
    block_coord_t by;
    pel_coord_t win_x0;
    pel_coord_t win_y0;
    mv_t center;
    logic [6:0] range_x;
    logic [4:0] range_y;
    mv_t [NumPartitions-1:0] best;
  } place_t;

  place_t search_q;
  coord_t row_base_q;
  part_geometry_t [NumPartitions-1:0] part_q;
  logic fetch_active_q;
  logic fetch_buffer_q;
  logic [ReadStepWidth-1:0] step_q;
  coord_t read_row;

  logic read_valid_q;
  read_req_t read_q;
  read_tag_t tag_q;
  logic [SwmFmeLatency:1] tag_valid_q;
  read_tag_t [SwmFmeLatency:1] tags_q;

  // Held fields and the copy of the search for the geometry
  always_ff @(posedge clk_i) begin
    if (load_valid_i) begin
      held_q[load_buffer_i].best <= load_i.best;
      held_q[load_buffer_i].cur <= load_i.cur;
      held_q[load_buffer_i].weight <= load_i.weight;
      held_q[load_buffer_i].depth10 <= load_i.depth10;
      search_q.window <= load_i.window;
      search_q.chained <= load_i.chained;
      search_q.seq_left <= load_i.seq_left;
      search_q.bx <= load_i.bx;
      search_q.by <= load_i.by;
      search_q.win_x0 <= load_i.win_x0;
      search_q.win_y0 <= load_i.win_y0;
      search_q.center <= load_i.center;
      search_q.range_x <= load_i.range_x;
      search_q.range_y <= load_i.range_y;
      search_q.best <= load_i.best;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geometry_valid_q  <= 1'b0;
      geometry_buffer_q <= 1'b0;
    end else if (flush_i) begin
      geometry_valid_q <= 1'b0;
    end else begin
      geometry_valid_q <= load_valid_i && (load_i.weight != '0);
      if (load_valid_i) geometry_buffer_q <= load_buffer_i;
    end
  end

  // Geometry: window area and region origin of each partition, block-relative
  always_ff @(posedge clk_i) begin
    if (geometry_valid_q) begin
      coord_t center_x;
      coord_t center_y;
      coord_t area_left;
      coord_t area_right;
      coord_t area_top;
      coord_t area_bottom;
      coord_t col_base;
      coord_t ring_mask;
      center_x = coord_t'(search_q.center.x);
      center_y = coord_t'(search_q.center.y);
      area_left = (center_x - coord_t'(search_q.range_x)) >>> 1;
      area_right = (center_x + coord_t'(search_q.range_x) + coord_t'(BlockSize - 1)) >>> 1;
      area_top = (center_y - coord_t'(search_q.range_y)) >>> 1;
      area_bottom = (center_y + coord_t'(search_q.range_y) + coord_t'(BlockSize - 1)) >>> 1;
      ring_mask = search_q.chained ? coord_t'(2 * Cfg.WindowSlots - 1) :
          coord_t'(Cfg.WindowSlots - 1);
      col_base = (coord_t'(search_q.seq_left) & ring_mask) * coord_t'(ChromaSlotPairs) +
          ((coord_t'(search_q.bx) * coord_t'(BlockSize) - coord_t'(search_q.win_x0)) >>> 1);
      row_base_q <= coord_t'(search_q.by) * coord_t'(ChromaBlockSize) -
          (coord_t'(search_q.win_y0) >>> 1);
      for (int part = 0; part < NumPartitions; part++) begin
        coord_t first_col;
        coord_t read_col;
        first_col = coord_t'(chroma_x0(part)) + region_base(search_q.best[part].x) - coord_t'(1);
        if (area_right - area_left >= coord_t'(ChromaRegionCols - 1)) begin
          read_col = (first_col < area_left) ? area_left :
              (first_col > area_right - coord_t'(ChromaRegionCols - 1)) ?
              area_right - coord_t'(ChromaRegionCols - 1) : first_col;
        end else begin
          read_col = area_left;
        end
        part_q[part].col <= 7'(col_base + read_col);
        for (int col = 0; col < ChromaRegionCols; col++) begin
          coord_t clamped;
          clamped = first_col + coord_t'(col);
          if (clamped < area_left) clamped = area_left;
          if (clamped > area_right) clamped = area_right;
          part_q[part].col_sel[col] <= ColSelWidth'(clamped - read_col);
        end
        part_q[part].first_row <= coord_t'(chroma_y0(
            part
        )) + region_base(
            search_q.best[part].y
        ) - coord_t'(1);
        part_q[part].area_top <= area_top;
        part_q[part].area_bottom <= area_bottom;
      end
    end
  end

  // Read steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_buffer_q <= 1'b0;
      step_q <= '0;
    end else if (flush_i) begin
      fetch_active_q <= 1'b0;
      step_q <= '0;
    end else if (geometry_valid_q) begin
      fetch_active_q <= 1'b1;
      fetch_buffer_q <= geometry_buffer_q;
      step_q <= '0;
    end else if (fetch_active_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == ReadStepWidth'(ChromaReads - 1)) fetch_active_q <= 1'b0;
    end
  end

  // Request and tag of the current step. Rows are clamped per read, which is exact
  // because an area is at least eight chroma rows high.
  always_comb begin
    int unsigned part;
    int unsigned index;
    coord_t wanted;
    coord_t start;
    coord_t window_mask;
    part  = 0;
    index = 0;
    for (int step = 0; step < ChromaReads; step++) begin
      if (step_q == ReadStepWidth'(step)) begin
        part  = read_part(step);
        index = read_index(step);
      end
    end
    wanted = part_q[part].first_row + coord_t'(ChromaRegionRows * index);
    start  = wanted;
    if (start > part_q[part].area_bottom - coord_t'(ChromaRegionRows - 1)) begin
      start = part_q[part].area_bottom - coord_t'(ChromaRegionRows - 1);
    end
    if (start < part_q[part].area_top) start = part_q[part].area_top;
    window_mask = search_q.chained ? coord_t'(2 * Cfg.WindowSlots * ChromaSlotPairs - 1) :
        coord_t'(Cfg.WindowSlots * ChromaSlotPairs - 1);

    read_q.window = search_q.window;
    read_q.chained = search_q.chained;
    read_q.col = 7'(coord_t'(part_q[part].col) & window_mask);
    read_row = row_base_q + start;
    read_q.row = 6'(read_row);

    tag_q.buffer = fetch_buffer_q;
    tag_q.level = 2'(part_level(part));
    tag_q.row = 4'((2 * chroma_y0(part)) + ChromaRegionRows * index);
    tag_q.col_group = chroma_x0(part) != 0;
    tag_q.wide = chroma_cols(part) == ChromaBlockSize;
    tag_q.col_sel = part_q[part].col_sel;
    for (int row = 0; row < ChromaRegionRows; row++) begin
      coord_t clamped;
      clamped = wanted + coord_t'(row);
      if (clamped < part_q[part].area_top) clamped = part_q[part].area_top;
      if (clamped > part_q[part].area_bottom) clamped = part_q[part].area_bottom;
      tag_q.row_sel[row] = RowSelWidth'(clamped - start);
    end
    tag_q.last = step_q == ReadStepWidth'(ChromaReads - 1);
  end

  read_req_t read_out_q;
  read_tag_t tag_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      tag_valid_q  <= '0;
    end else if (flush_i) begin
      read_valid_q <= 1'b0;
      tag_valid_q  <= '0;
    end else begin
      read_valid_q <= fetch_active_q;
      tag_valid_q  <= {tag_valid_q[SwmFmeLatency-1:1], read_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    read_out_q <= read_q;
    tag_out_q <= tag_q;
    tags_q <= {tags_q[SwmFmeLatency-1:1], tag_out_q};
  end

  assign read_valid_o = read_valid_q;
  assign read_o = read_out_q;

  // Region writes, from the port data straight into the buffer. The data is padded
  // to 16 columns so that every column select reads a defined entry.
  pair_t [ChromaRegionRows-1:0][(1<<ColSelWidth)-1:0] padded;

  always_comb begin
    padded = '0;
    for (int row = 0; row < ChromaRegionRows; row++) begin
      for (int col = 0; col < ChromaRegionCols; col++) padded[row][col] = read_data_i[row][col];
    end
  end

  for (genvar level = 0; level < ChromaLevels; level++) begin : gen_level
    for (genvar row = 0; row < RegionRows; row++) begin : gen_row
      for (genvar col = 0; col < RegionCols; col++) begin : gen_col
        if (region_used(level, row, col)) begin : gen_used
          localparam int unsigned ReadRow = row % ChromaRegionRows;
          localparam int unsigned ReadCol = col % 8;
          localparam int unsigned WideCol = col;
          for (genvar buffer = 0; buffer < 2; buffer++) begin : gen_buffer
            logic write;
            pair_t data;
            /* verilator lint_off UNUSEDSIGNAL */  // the last flag is the ready's
            read_tag_t tag;
            /* verilator lint_on UNUSEDSIGNAL */
            assign tag = tags_q[SwmFmeLatency];
            // Narrow partitions fill columns 0 to 7 of their column group, wide
            // ones columns 0 to 11
            always_comb begin
              write = tag_valid_q[SwmFmeLatency] && tag.buffer == 1'(buffer) &&
                  tag.level == 2'(level) && tag.row[3:2] == 2'(row / ChromaRegionRows);
              if (tag.wide) write = write && (col < ChromaRegionCols);
              else write = write && (tag.col_group == 1'(col / 8));
              data = padded[tag.row_sel[ReadRow]][tag.col_sel[tag.wide?WideCol%12 : ReadCol]];
            end
            always_ff @(posedge clk_i) begin
              if (write) region_q[buffer][level][row][col] <= data;
            end
          end
        end else begin : gen_unused
          for (genvar buffer = 0; buffer < 2; buffer++) begin : gen_buffer
            assign region_q[buffer][level][row][col] = '0;
          end
        end
      end
    end
  end

  // Ready once the last region of the buffer is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (flush_i) begin
      ready_q <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (load_valid_i && load_buffer_i == 1'(buffer)) begin
          ready_q[buffer] <= load_i.weight == '0;
        end else if (tag_valid_q[SwmFmeLatency] && tags_q[SwmFmeLatency].last &&
                     tags_q[SwmFmeLatency].buffer == 1'(buffer)) begin
          ready_q[buffer] <= 1'b1;
        end
      end
    end
  end

  assign held_o   = held_q;
  assign region_o = region_q;
  assign ready_o  = ready_q;
  assign busy_o   = geometry_valid_q || fetch_active_q || read_valid_q || (tag_valid_q != '0);

`ifndef SYNTHESIS
  // A load waits for the previous fetch, and never hits the buffer being filled
  load_after_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_i |-> !geometry_valid_q && !fetch_active_q);
  load_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_i && (tag_valid_q != '0) |-> tags_q[SwmFmeLatency].buffer != load_buffer_i);
  read_rows_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_active_q |-> read_row >= 0 &&
      read_row <= coord_t'(ChromaWindowRows - ChromaRegionRows));
  read_row_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_active_q |-> !$isunknown(
      read_q
  ) && !$isunknown(
      tag_q
  ));
  read_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      geometry_valid_q |=> fetch_active_q [* ChromaReads] ##1 !fetch_active_q);
  col_sel_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_active_q |-> tag_q.col_sel[0] < ColSelWidth'(ChromaRegionCols) &&
      tag_q.col_sel[ChromaRegionCols-1] < ColSelWidth'(ChromaRegionCols));
  written_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid_q[SwmFmeLatency] |-> !ready_q[tags_q[SwmFmeLatency].buffer]);
`endif

endmodule
