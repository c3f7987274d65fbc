// Loads generated source frames into sample planes and memory lines.
package kv_frame_io_pkg;

  import kv_pixel_pkg::*;

  // MEMORY IMAGE
  class kv_image;
    bit [511:0] line[int];  // 64-byte lines from offset 0 of the buffer

    function int byte_at(int offset);
      bit [511:0] word;
      word = line[offset / 64];
      return int'(word[(offset%64)*8+:8]);
    endfunction
  endclass

  // FRAME SET
  // One recipe rendered into buffers: meta.txt and buf<k>.hex from the frame script.
  class kv_frame_set;
    string dir;
    int    width;
    int    height;
    bit    p010;
    int    pitch;
    int    chroma_offset;
    int    buffers;
    kv_image images[$];
    kv_frame_planes planes[$];

    function new(string dir);
      this.dir = dir;
    endfunction

    // Returns 0 when a file is missing or malformed.
    function bit load();
      int fd;
      int fields;
      int fmt;
      fd = $fopen({dir, "/meta.txt"}, "r");
      if (fd == 0) begin
        $display("frame set %s: meta.txt not found", dir);
        return 0;
      end
      fields = $fscanf(fd, "%d %d %d %d %d %d", width, height, fmt, pitch, chroma_offset, buffers);
      $fclose(fd);
      if (fields != 6) begin
        $display("frame set %s: meta.txt has %0d fields", dir, fields);
        return 0;
      end
      p010 = (fmt == 1);
      for (int b = 0; b < buffers; b++) begin
        kv_image image;
        string name;
        name = $sformatf("%s/buf%0d.hex", dir, b);
        fd = $fopen(name, "r");
        if (fd == 0) begin
          $display("frame set %s: %s not found", dir, name);
          return 0;
        end
        image = new();
        while (!$feof(fd)) begin
          bit [511:0] word;
          if ($fscanf(fd, "%h\n", word) == 1) image.line[image.line.size()] = word;
          else break;
        end
        $fclose(fd);
        if (image.line.size() != (chroma_offset + pitch * height / 2) / 64) begin
          $display("frame set %s: %s has %0d lines", dir, name, image.line.size());
          return 0;
        end
        images.push_back(image);
        planes.push_back(decode(image));
      end
      return 1;
    endfunction

    function int sample_at(kv_image image, int offset);
      if (!p010) return image.byte_at(offset);
      return ((image.byte_at(offset + 1) << 8) | image.byte_at(offset)) >> 6;
    endfunction

    function kv_frame_planes decode(kv_image image);
      kv_frame_planes frame;
      int bps;
      bps = p010 ? 2 : 1;
      frame = new();
      frame.p010 = p010;
      frame.luma = new(width, height);
      frame.cb = new(width / 2, height / 2);
      frame.cr = new(width / 2, height / 2);
      for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++)
          frame.luma.sample[y*width+x] = sample_at(image, y * pitch + x * bps);
      for (int y = 0; y < height / 2; y++)
        for (int x = 0; x < width / 2; x++) begin
          frame.cb.sample[y*(width/2)+x] = sample_at(image, chroma_offset + y * pitch + 2 * x * bps);
          frame.cr.sample[y*(width/2)+x] =
              sample_at(image, chroma_offset + y * pitch + (2 * x + 1) * bps);
        end
      return frame;
    endfunction
  endclass

  // SYNTHETIC FRAME SET
  // Frames built in the testbench for sizes that no rendered recipe has. Each sample is a
  // smooth ramp plus hashed noise, so neighbouring lines and buffers differ.
  class kv_synth_frame_set extends kv_frame_set;

    function new(string name);
      super.new(name);
    endfunction

    static function int noise(int x, int y, int b);
      int unsigned h;
      h = x * 32'h9E37_79B1 ^ y * 32'h85EB_CA77 ^ (b + 1) * 32'hC2B2_AE3D;
      h = h ^ (h >> 15);
      h = h * 32'h2C1B_3C6D;
      h = h ^ (h >> 12);
      return int'(h & 32'h0000_00FF);
    endfunction

    function void put_sample(kv_image image, int offset, int value);
      bit [511:0] word;
      if (!image.line.exists(offset / 64)) image.line[offset / 64] = '0;
      word = image.line[offset / 64];
      if (p010) begin
        word[(offset%64)*8+:16] = 16'(value << 6);
      end else begin
        word[(offset%64)*8+:8] = 8'(value);
      end
      image.line[offset / 64] = word;
    endfunction

    function int sample_value(int x, int y, int b, int plane);
      int range, ramp;
      range = p010 ? 1024 : 256;
      ramp = ((x * 3 + y * 5 + plane * 40) % range);
      return (ramp * 3 / 4 + (noise(x, y + 9000 * plane, b) * range / 256) / 4) % range;
    endfunction

    // Returns 0 when the layout cannot hold the frame.
    function bit build(int width, int height, bit p010, int buffers);
      int bps;
      this.width = width;
      this.height = height;
      this.p010 = p010;
      this.buffers = buffers;
      bps = p010 ? 2 : 1;
      pitch = ((width * bps + 63) / 64) * 64;
      chroma_offset = pitch * height;
      if (width % 2 != 0 || height % 2 != 0) return 0;
      for (int b = 0; b < buffers; b++) begin
        kv_image image;
        image = new();
        for (int y = 0; y < height; y++)
          for (int x = 0; x < width; x++) put_sample(image, y * pitch + x * bps, sample_value(x, y, b, 0));
        for (int y = 0; y < height / 2; y++)
          for (int x = 0; x < width / 2; x++) begin
            put_sample(image, chroma_offset + y * pitch + 2 * x * bps, sample_value(x, y, b, 1));
            put_sample(image, chroma_offset + y * pitch + (2 * x + 1) * bps, sample_value(x, y, b, 2));
          end
        images.push_back(image);
        planes.push_back(decode(image));
      end
      return 1;
    endfunction
  endclass

endpackage
