// Coverage of the tiled RAMs of a macro build, filled by the bound monitors
package tb_tile_cover_pkg;

  typedef struct {
    string ram;
    int row;
    int tile_width;
    bit written;
    bit read;
    bit collision;
    bit masked_collision;
    logic [63:0] wr_bits;
  } tile_t;

  // Address bits 5:0 of the wrapper's writes and reads
  typedef struct {
    int width;
    logic [63:0] wr_residues;
    logic [63:0] rd_residues;
  } port_t;

  tile_t tiles[$];
  port_t ports[string];

  // Row from which on a RAM's tiles are never read by design
  int read_exempt_from[string];

  function automatic int find(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A tile's path runs through its wrapper's g_tiles.g_row[N] scope
  function automatic int add_tile(input string path, input int tile_width);
    tile_t tile;
    int at;
    int row_at;
    at = find(path, ".g_tiles");
    row_at = find(path, ".g_row[");
    tile.ram = (at < 0) ? path : path.substr(0, at - 1);
    tile.row = (row_at < 0) ? 0 : path.substr(row_at + 7, path.len() - 1).atoi();
    tile.tile_width = tile_width;
    tile.written = 1'b0;
    tile.read = 1'b0;
    tile.collision = 1'b0;
    tile.masked_collision = 1'b0;
    tile.wr_bits = '0;
    tiles.push_back(tile);
    return tiles.size() - 1;
  endfunction

  // The port monitor sits in the wrapper itself, so the RAM is its parent scope
  function automatic string add_port(input string path, input int width);
    string ram;
    int at;
    at = path.len() - 1;
    while (at > 0 && path[at] != ".") begin
      at--;
    end
    ram = path.substr(0, at - 1);
    ports[ram] = '{width: width, wr_residues: '0, rd_residues: '0};
    return ram;
  endfunction

  // Entries a tile word holds: the largest power of two that fits
  function automatic int lanes(input int width, input int tile_width);
    int count = 1;
    while (2 * count * width <= tile_width) begin
      count *= 2;
    end
    return count;
  endfunction

  function automatic logic [63:0] low_bits(input int count);
    return (count >= 64) ? '1 : ((64'd1 << count) - 1);
  endfunction

  function automatic logic [63:0] lanes_of(input logic [63:0] residues, input int pack);
    logic [63:0] seen = '0;
    for (int r = 0; r < 64; r++) begin
      if (residues[r]) begin
        seen[r%pack] = 1'b1;
      end
    end
    return seen;
  endfunction

  // Prints one line per tiled RAM and returns the number of gaps
  function automatic int check();
    int errors = 0;
    foreach (ports[ram]) begin
      int count = 0;
      int unwritten = 0;
      int unread = 0;
      int exempt = 0;
      int collided = 0;
      int masked = 0;
      int tile_width = 0;
      int pack;
      logic [63:0] bits = '0;
      logic [63:0] need_bits;
      logic [63:0] need_lanes;
      logic [63:0] wr_lanes;
      logic [63:0] rd_lanes;
      foreach (tiles[i]) begin
        if (tiles[i].ram == ram) begin
          count++;
          tile_width = tiles[i].tile_width;
          bits |= tiles[i].wr_bits;
          unwritten += int'(!tiles[i].written);
          if (read_exempt_from.exists(ram) && tiles[i].row >= read_exempt_from[ram]) begin
            exempt++;
          end else begin
            unread += int'(!tiles[i].read);
          end
          collided += int'(tiles[i].collision);
          masked += int'(tiles[i].masked_collision);
        end
      end
      if (count == 0) begin
        continue;
      end
      pack = lanes(ports[ram].width, tile_width);
      need_bits = low_bits((pack > 1) ? pack * ports[ram].width : tile_width);
      need_lanes = low_bits(pack);
      wr_lanes = lanes_of(ports[ram].wr_residues, pack);
      rd_lanes = lanes_of(ports[ram].rd_residues, pack);
      $display(
          "tiles %s: %0d tiles, %0d entries a word, %0d unwritten, %0d unread, %0d never read by design, lanes written %0h read %0h; a write beside a read of the word in %0d tiles, masked in %0d",
          ram, count, pack, unwritten, unread, exempt, wr_lanes, rd_lanes, collided, masked);
      if (unwritten != 0 || unread != 0) begin
        errors++;
      end
      if ((bits & need_bits) != need_bits) begin
        $display("tiles %s: tile word bits %0h never written", ram, need_bits & ~bits);
        errors++;
      end
      if (wr_lanes != need_lanes || rd_lanes != need_lanes) begin
        $display("tiles %s: lanes not both written and read", ram);
        errors++;
      end
      if (pack > 1 && masked == 0) begin
        $display("tiles %s: no masked write beside a read of the same word", ram);
        errors++;
      end
    end
    foreach (tiles[i]) begin
      if (!ports.exists(tiles[i].ram)) begin
        $display("tiles: %s has no port monitor", tiles[i].ram);
        errors++;
        break;
      end
    end
    if (tiles.size() == 0) begin
      $display("tiles: no tile monitor registered");
      errors++;
    end
    return errors;
  endfunction

endpackage
