// Types shared by the partition aggregation submodules
package wme_agg_pkg;

  import wme_pkg::*;

  localparam int unsigned Lanes = 4;
  localparam int unsigned Banks = 4;
  localparam int unsigned NumMaps = 2;
  localparam int unsigned LeftMap = 0;
  localparam int unsigned RightMap = 1;
  localparam int unsigned ListLength = AreaListLength;

  // A pass of an aggregating job holds at most four searches, and its state is kept by
  // member, so a later pass reuses it
  localparam int unsigned Members = 4;

  // ime can hold this many started searches whose region pass has not begun
  localparam int unsigned StartedSearches = 3;

  // Largest region of an aggregating job
  localparam int unsigned MaxRefineX = 96;
  localparam int unsigned MaxRefineY = 24;

  // Words of one map bank: rows times groups of four columns, over every region that
  // passes the candidate limit (25 by 49 vectors gives 7 * 49)
  function automatic int unsigned max_bank_words();
    int unsigned words;
    words = 0;
    for (int unsigned rx = 0; rx <= MaxRefineX; rx++) begin
      for (int unsigned ry = 0; ry <= MaxRefineY; ry++) begin
        if ((2 * rx + 1) * (2 * ry + 1) <= AggregateMaxCandidates &&
            (2 * ry + 1) * ((rx + 2) / 2) > words) begin
          words = (2 * ry + 1) * ((rx + 2) / 2);
        end
      end
    end
    return words;
  endfunction

  localparam int unsigned MapDepth = max_bank_words();
  localparam int unsigned MapAddrWidth = $clog2(MapDepth);

  // Map entries hold a sum of up to four 16x16 SADs
  localparam int unsigned EntryWidth = Sad16Width + 2;
  localparam int unsigned HalfWidth = EntryWidth + 1;
  localparam int unsigned WordWidth = Members * EntryWidth;

  // Region offsets within a map, and its row length in words
  localparam int unsigned RowWidth = 6;
  localparam int unsigned ColWidth = 10;
  localparam int unsigned GroupWidth = 6;
  localparam int unsigned RowWordWidth = RowWidth + GroupWidth;

  localparam int unsigned AreaCoordWidth = BlockCoordWidth - 2;
  localparam int unsigned VectorCostWidth = 17;
  // Costs of a 32x32 and a 64x32 SAD plus one vector cost, as carried between stripes
  localparam int unsigned QuadCostWidth = EntryWidth + 1;
  localparam int unsigned HalfCostWidth = HalfWidth + 1;
  localparam int unsigned EntrySumWidth = TableWidth + 1;
  localparam int unsigned ProductWidth = LambdaWidth + EntrySumWidth;
  localparam int unsigned AreaKeyWidth = AreaCostWidth + MagWidth + 2 * MvWidth;
  localparam int unsigned CountWidth = $clog2(ListLength + 1);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [MapAddrWidth-1:0] map_addr_t;
  typedef logic [AreaCoordWidth-1:0] area_coord_t;
  typedef logic [VectorCostWidth-1:0] vector_cost_t;
  typedef logic [QuadCostWidth-1:0] quad_cost_t;
  typedef logic [HalfCostWidth-1:0] half_cost_t;
  typedef logic [MagWidth-1:0] magnitude_t;
  typedef logic [AreaKeyWidth-1:0] area_key_t;
  typedef logic [CountWidth-1:0] list_count_t;
  typedef logic [1:0] lane_t;
  typedef logic [$clog2(Members)-1:0] member_id_t;

  // Areas per row and blocks of a job slot's record field
  typedef struct packed {
    logic [AreaCoordWidth:0] areas_x;
    logic [15:0] blocks;
  } geometry_t;

  // One access of a map bank. It returns the entry plus the SAD, or the SAD alone when
  // add is clear, and write stores that value back.
  typedef struct packed {
    logic valid;
    logic write;
    logic add;
    member_id_t member;
    map_addr_t addr;
    sad16_t sad;
  } bank_op_t;

  // Stream flags carried with every beat
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    slot_t slot;
    member_id_t member;
    line_addr_t record_addr;
    logic job_last;
    logic pass_last;
    area_coord_t area_x;
    area_coord_t area_y;
    logic top;
    logic right;
    logic [1:0] block;
    logic complete;
    logic quad_close;
    logic left_complete;
    logic close;
    logic record_close;
    logic wide;
  } tag_t;

  // Vectors and region rectangle in integer pel
  typedef struct packed {
    mv_comp_t x0;
    mv_comp_t x1;
    mv_comp_t y0;
    mv_comp_t y1;
  } rect_t;

  // Per-lane candidate data after the map, in quarter pel
  typedef struct packed {
    logic [Lanes-1:0] active;
    mv_comp_t [Lanes-1:0] x;
    mv_comp_t y;
  } lanes_t;

  // Lane list entry of a 64x32 candidate. The key holds the 64x32 cost against the
  // left quadrant's predictor. left_cost is the left 32x32 SAD with the same vector
  // cost and right_cost the right 32x32 SAD with the right quadrant's.
  typedef struct packed {
    logic valid;
    area_key_t key;
    area_cost_t left_cost;
    area_cost_t right_cost;
  } list_entry_t;

  typedef list_entry_t [ListLength-1:0] list_t;

  // Best candidate of an area partition
  typedef struct packed {
    logic valid;
    area_cost_t cost;
    mv_t vector;
  } area_result_t;

  // Carried candidate of the bottom stripe. Its costs take only the bits they can
  // reach, so that a carried entry still fits eight macro columns.
  typedef struct packed {
    mv_t vector;
    half_cost_t cost;
    quad_cost_t left_cost;
    quad_cost_t right_cost;
  } carried_t;

  // What the top stripe of an area leaves for its bottom stripe
  typedef struct packed {
    list_count_t count;
    carried_t [ListLength-1:0] list;
    area_result_t top_left;
    area_result_t top_right;
  } carry_t;

  // Area record as queued, in two entries. Bits that are always zero are left out: the
  // byte offset and top bits of the address, the fraction bits of the integer vectors
  // and the reserved top byte of the data. Every record has an order entry with its
  // address and the 32x32 top-left partition. Only a wide record, whose area holds a
  // partition besides that one, also takes a data entry with the other eight.
  localparam int unsigned VectorBits = 2 * MvWidth;
  localparam int unsigned PackedVectorBits = 2 * (MvWidth - 2);
  localparam int unsigned LowCostWidth = 21;
  localparam int unsigned HighCostWidth = AreaCostWidth - LowCostWidth;
  localparam int unsigned CostBase = NumAreaPartitions * VectorBits;
  localparam int unsigned ValidBase = CostBase + NumAreaPartitions * LowCostWidth;
  localparam int unsigned HighCostBase = ValidBase + NumAreaPartitions;
  localparam int unsigned TopLeft = int'(Area32x32TopLeft);

  typedef struct packed {
    logic [PackedVectorBits-1:0] vector;
    logic [HighCostWidth-1:0] high_cost;
    logic [LowCostWidth-1:0] low_cost;
    logic valid;
  } part_entry_t;

  typedef struct packed {
    slot_t slot;
    line_addr_t line;
    logic last;
    logic wide;
    part_entry_t top_left;
  } order_entry_t;

  typedef part_entry_t [NumAreaPartitions-2:0] data_entry_t;

  typedef struct packed {
    order_entry_t order;
    data_entry_t  data;
  } queue_entry_t;

  // Data entry index of a partition other than the top left
  function automatic int unsigned data_index(int unsigned part);
    return (part < TopLeft) ? part : part - 1;
  endfunction

  function automatic part_entry_t compact_part(logic [RecordBits-1:0] data, int unsigned part);
    part_entry_t entry;
    entry.vector = {
      data[part*VectorBits+MvWidth+2+:MvWidth-2], data[part*VectorBits+2+:MvWidth-2]
    };
    entry.high_cost = data[HighCostBase+part*HighCostWidth+:HighCostWidth];
    entry.low_cost = data[CostBase+part*LowCostWidth+:LowCostWidth];
    entry.valid = data[ValidBase+part];
    return entry;
  endfunction

  // A record that is not wide leaves its data entry zero
  function automatic queue_entry_t compact_record(area_record_t record, logic wide);
    queue_entry_t entry;
    entry.order.slot = record.slot;
    entry.order.line = record.addr[6+:$bits(line_addr_t)];
    entry.order.last = record.last;
    entry.order.wide = wide;
    entry.order.top_left = compact_part(record.data, TopLeft);
    entry.data = '0;
    for (int unsigned part = 0; part < NumAreaPartitions; part++) begin
      if (part != TopLeft && wide) entry.data[data_index(part)] = compact_part(record.data, part);
    end
    return entry;
  endfunction

  function automatic area_record_t expand_record(queue_entry_t entry);
    area_record_t record;
    record.slot = entry.order.slot;
    record.addr = addr_t'({entry.order.line, 6'b0});
    record.data = '0;
    for (int unsigned part = 0; part < NumAreaPartitions; part++) begin
      part_entry_t field;
      field = (part == TopLeft) ? entry.order.top_left : entry.data[data_index(part)];
      record.data[part*VectorBits+:MvWidth] = {field.vector[0+:MvWidth-2], 2'b00};
      record.data[part*VectorBits+MvWidth+:MvWidth] = {field.vector[MvWidth-2+:MvWidth-2], 2'b00};
      record.data[HighCostBase+part*HighCostWidth+:HighCostWidth] = field.high_cost;
      record.data[CostBase+part*LowCostWidth+:LowCostWidth] = field.low_cost;
      record.data[ValidBase+part] = field.valid;
    end
    record.last = entry.order.last;
    return record;
  endfunction

  // Key of a quarter-pel candidate with its magnitude formed ahead
  function automatic area_key_t area_key(area_cost_t cost, magnitude_t magnitude, mv_t vector);
    return {
      cost,
      magnitude,
      ~vector.y[MvWidth-1],
      vector.y[MvWidth-2:0],
      ~vector.x[MvWidth-1],
      vector.x[MvWidth-2:0]
    };
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // each helper reads one field of the key
  function automatic mv_t key_vector(area_key_t key);
    mv_t vector;
    vector.x = {~key[MvWidth-1], key[MvWidth-2:0]};
    vector.y = {~key[2*MvWidth-1], key[2*MvWidth-2:MvWidth]};
    return vector;
  endfunction

  function automatic area_cost_t key_cost(area_key_t key);
    return key[AreaKeyWidth-1-:AreaCostWidth];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic area_result_t key_result(logic valid, area_key_t key);
    area_result_t result;
    result.valid  = valid;
    result.cost   = key_cost(key);
    result.vector = key_vector(key);
    return result;
  endfunction

  // Candidate order with invalid entries last
  function automatic logic key_before(logic valid_a, area_key_t key_a, logic valid_b,
                                      area_key_t key_b);
    return valid_a && (!valid_b || key_a < key_b);
  endfunction

  function automatic logic [MvWidth-1:0] component_magnitude(mv_comp_t value);
    return value[MvWidth-1] ? MvWidth'(-value) : MvWidth'(value);
  endfunction

endpackage
