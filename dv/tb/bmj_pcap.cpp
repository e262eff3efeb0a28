// Pcap writer for the MAC model, nanosecond timestamps, Ethernet link type
#include <cstdint>
#include <cstdio>
#include <vector>

static std::vector<FILE*> files;

static void put32(FILE* f, uint32_t v) { fwrite(&v, 4, 1, f); }
static void put16(FILE* f, uint16_t v) { fwrite(&v, 2, 1, f); }

extern "C" int bmj_pcap_open(const char* name) {
  FILE* f = fopen(name, "wb");
  if (!f) return -1;
  put32(f, 0xa1b23c4du);
  put16(f, 2);
  put16(f, 4);
  put32(f, 0);
  put32(f, 0);
  put32(f, 65535);
  put32(f, 1);
  files.push_back(f);
  return (int)files.size() - 1;
}

extern "C" void bmj_pcap_begin(int handle, long long time_ns, int length) {
  if (handle < 0 || handle >= (int)files.size() || !files[handle]) return;
  FILE* f = files[handle];
  put32(f, (uint32_t)(time_ns / 1000000000LL));
  put32(f, (uint32_t)(time_ns % 1000000000LL));
  put32(f, (uint32_t)length);
  put32(f, (uint32_t)length);
}

extern "C" void bmj_pcap_byte(int handle, int value) {
  if (handle < 0 || handle >= (int)files.size() || !files[handle]) return;
  fputc(value & 0xff, files[handle]);
}

extern "C" void bmj_pcap_close(int handle) {
  if (handle < 0 || handle >= (int)files.size() || !files[handle]) return;
  fclose(files[handle]);
  files[handle] = nullptr;
}

extern "C" void bmj_pcap_close_all() {
  for (auto& f : files)
    if (f) {
      fclose(f);
      f = nullptr;
    }
}
